// Curassow-SLS shared definitions

package cur_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned ports;          // read ports: 1, 2 or 4
    int unsigned reducers;       // 2 to 16
    int unsigned lanes;          // 8, 16 or 32
    int unsigned reads;          // reads in flight per port: 32 to 256
    int unsigned rob_beats;      // reorder buffer beats per port
    int unsigned slots;          // chunk slots per reducer
    int unsigned acc_words;      // accumulator FP32 values per reducer
    int unsigned merge_words;    // merge buffer FP32 values
    int unsigned window;         // chunk window entries
    int unsigned jobs;           // jobs in flight: 2 to 8
    int unsigned idx_blocks;     // index buffer blocks of 16 entries
    int unsigned idx_unslotted;  // chunks without a slot that may hold a block
    int unsigned cache_lines;    // hot-row cache lines per port: 0, or 256 to 4096
    bit          training;       // training variant
  } cfg_t;

  localparam cfg_t CfgDefault = '{
      ports: 4,
      reducers: 8,
      lanes: 16,
      reads: 256,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 32768,
      window: 256,
      jobs: 4,
      idx_blocks: 256,
      idx_unslotted: 128,
      cache_lines: 1024,
      training: 1'b0
  };

  localparam cfg_t CfgReduced = '{
      ports: 1,
      reducers: 2,
      lanes: 8,
      reads: 256,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 32768,
      window: 256,
      jobs: 4,
      idx_blocks: 256,
      idx_unslotted: 128,
      cache_lines: 256,
      training: 1'b0
  };

  localparam cfg_t CfgSmallest = '{
      ports: 1,
      reducers: 2,
      lanes: 8,
      reads: 32,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 32768,
      window: 256,
      jobs: 2,
      idx_blocks: 256,
      idx_unslotted: 128,
      cache_lines: 0,
      training: 1'b0
  };

  localparam cfg_t CfgLargest = '{
      ports: 4,
      reducers: 16,
      lanes: 32,
      reads: 256,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 32768,
      window: 256,
      jobs: 8,
      idx_blocks: 256,
      idx_unslotted: 128,
      cache_lines: 4096,
      training: 1'b0
  };

  localparam cfg_t CfgTraining = '{
      ports: 4,
      reducers: 8,
      lanes: 16,
      reads: 256,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 32768,
      window: 256,
      jobs: 4,
      idx_blocks: 256,
      idx_unslotted: 128,
      cache_lines: 1024,
      training: 1'b1
  };

  localparam cfg_t CfgTrainingReduced = '{
      ports: 1,
      reducers: 2,
      lanes: 8,
      reads: 256,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 32768,
      window: 256,
      jobs: 4,
      idx_blocks: 256,
      idx_unslotted: 128,
      cache_lines: 256,
      training: 1'b1
  };

  localparam cfg_t CfgTrainingSmallest = '{
      ports: 1,
      reducers: 2,
      lanes: 8,
      reads: 32,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 32768,
      window: 256,
      jobs: 2,
      idx_blocks: 256,
      idx_unslotted: 128,
      cache_lines: 0,
      training: 1'b1
  };

  localparam cfg_t CfgTrainingLargest = '{
      ports: 4,
      reducers: 16,
      lanes: 32,
      reads: 256,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 32768,
      window: 256,
      jobs: 8,
      idx_blocks: 256,
      idx_unslotted: 128,
      cache_lines: 4096,
      training: 1'b1
  };

  // Inference builds at the corners of the parameter range
  localparam cfg_t CfgTwoPorts = '{
      ports: 2,
      reducers: 8,
      lanes: 16,
      reads: 256,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 32768,
      window: 256,
      jobs: 4,
      idx_blocks: 256,
      idx_unslotted: 128,
      cache_lines: 1024,
      training: 1'b0
  };

  localparam cfg_t CfgTwoReducers = '{
      ports: 4,
      reducers: 2,
      lanes: 16,
      reads: 256,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 32768,
      window: 256,
      jobs: 4,
      idx_blocks: 256,
      idx_unslotted: 128,
      cache_lines: 1024,
      training: 1'b0
  };

  localparam cfg_t CfgThreeReducers = '{
      ports: 4,
      reducers: 3,
      lanes: 16,
      reads: 256,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 32768,
      window: 256,
      jobs: 4,
      idx_blocks: 256,
      idx_unslotted: 128,
      cache_lines: 1024,
      training: 1'b0
  };

  localparam cfg_t CfgTwelveReducers = '{
      ports: 4,
      reducers: 12,
      lanes: 16,
      reads: 256,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 32768,
      window: 256,
      jobs: 4,
      idx_blocks: 256,
      idx_unslotted: 128,
      cache_lines: 1024,
      training: 1'b0
  };

  localparam cfg_t CfgSixteenReducers = '{
      ports: 4,
      reducers: 16,
      lanes: 8,
      reads: 256,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 32768,
      window: 256,
      jobs: 4,
      idx_blocks: 256,
      idx_unslotted: 128,
      cache_lines: 1024,
      training: 1'b0
  };

  localparam cfg_t CfgReads64 = '{
      ports: 4,
      reducers: 8,
      lanes: 16,
      reads: 64,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 32768,
      window: 256,
      jobs: 4,
      idx_blocks: 256,
      idx_unslotted: 128,
      cache_lines: 1024,
      training: 1'b0
  };

  localparam cfg_t CfgReads128 = '{
      ports: 4,
      reducers: 8,
      lanes: 16,
      reads: 128,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 32768,
      window: 256,
      jobs: 4,
      idx_blocks: 256,
      idx_unslotted: 128,
      cache_lines: 1024,
      training: 1'b0
  };

  // Fixed limits of the specification
  localparam int unsigned MaxDim = 1024;
  localparam int unsigned MaxPorts = 4;
  localparam int unsigned MaxReducers = 16;
  localparam int unsigned MaxLanes = 32;
  localparam int unsigned MaxJobs = 8;
  localparam int unsigned MaxBagLen = 1 << 24;
  localparam int unsigned MinLog2Chunk = 4;
  localparam int unsigned MaxLog2Chunk = 12;
  localparam int unsigned MergeStackDepth = 21;
  localparam int unsigned Rings = 4;
  localparam int unsigned SlotWords = 128;
  localparam int unsigned IdxBlockEntries = 16;
  localparam int unsigned MergeBlockLines = 4;
  localparam int unsigned HazardEntries = 256;
  localparam int unsigned ParkedEntries = 64;
  localparam int unsigned GradWords = 4096;
  localparam int unsigned UpdLanes = 16;
  localparam int unsigned CacheWays = 4;
  localparam int unsigned CacheMinLines = 256;
  localparam int unsigned CacheMaxLines = 4096;
  localparam int unsigned PinWindows = 4;
  localparam int unsigned CacheCntW = 32;

  // Named widths
  localparam int unsigned AddrW = 64;
  localparam int unsigned RowDataW = 512;
  localparam int unsigned RowBeatBytes = RowDataW / 8;
  localparam int unsigned IdxDataW = 128;
  localparam int unsigned RowIdW = 8;
  localparam int unsigned IdxIdW = 4;
  localparam int unsigned FpW = 32;
  localparam int unsigned JobW = 3;
  localparam int unsigned RingW = 2;
  localparam int unsigned PortW = 2;
  localparam int unsigned RedW = 4;
  localparam int unsigned SlotW = 3;
  // The deep merge proof narrows window indices so that they wrap within its depth
`ifdef CUR_FORMAL_WINW
  localparam int unsigned WinW = `CUR_FORMAL_WINW;
`else
  localparam int unsigned WinW = 8;
`endif
  localparam int unsigned BagW = 32;
  localparam int unsigned PosW = 48;
  localparam int unsigned LenW = 25;
  localparam int unsigned ChunkW = 21;
  localparam int unsigned InChunkW = 13;
  localparam int unsigned DimW = 11;
  localparam int unsigned LineW = 7;
  localparam int unsigned Log2ChunkW = 4;
  localparam int unsigned DescIdxW = 16;
  localparam int unsigned IndexW = 64;
  localparam int unsigned AxisUserW = 35;
  localparam int unsigned WrIdW = 8;
  localparam int unsigned WrTagW = 10;
  localparam int unsigned WrBytesW = 13;
  localparam int unsigned HazW = 8;

  // Derived sizes
  function automatic int unsigned lines_per_slot(cfg_t cfg);
    return SlotWords / cfg.lanes;
  endfunction

  function automatic int unsigned merge_blocks(cfg_t cfg);
    return cfg.merge_words / (MergeBlockLines * cfg.lanes);
  endfunction

  function automatic int unsigned slot_groups(cfg_t cfg);
    return cfg.reducers * cfg.slots;
  endfunction

  // Elaboration check of a build configuration
  function automatic bit cfg_legal(cfg_t cfg);
    bit ok;
    ok = 1'b1;
    ok &= cfg.ports inside {1, 2, 4};
    ok &= cfg.reducers >= 2 && cfg.reducers <= MaxReducers;
    ok &= cfg.lanes inside {8, 16, 32};
    ok &= cfg.reads >= 32 && cfg.reads <= 256 && (cfg.reads & (cfg.reads - 1)) == 0;
    ok &= cfg.rob_beats == 512;
    ok &= cfg.slots == 8;
    ok &= cfg.acc_words == MaxDim;
    ok &= cfg.merge_words >= MergeStackDepth * MaxDim;
    ok &= (cfg.merge_words & (cfg.merge_words - 1)) == 0;
    ok &= cfg.window == 256;
    ok &= cfg.jobs >= 2 && cfg.jobs <= MaxJobs;
    ok &= cfg.idx_blocks >= cfg.idx_unslotted + slot_groups(cfg);
    ok &= cfg.cache_lines == 0
        || (cfg.cache_lines >= CacheMinLines && cfg.cache_lines <= CacheMaxLines
            && (cfg.cache_lines & (cfg.cache_lines - 1)) == 0);
    return ok;
  endfunction

  // Descriptor encodings
  typedef enum logic [2:0] {
    RowFp32 = 3'd0,
    RowFp16 = 3'd1,
    RowBf16 = 3'd2,
    RowInt8 = 3'd3,
    RowInt4 = 3'd4,
    RowE4m3 = 3'd5,
    RowE5m2 = 3'd6
  } row_fmt_e;

  typedef enum logic [1:0] {
    PoolSum      = 2'd0,
    PoolWeighted = 2'd1,
    PoolMean     = 2'd2,
    PoolMax      = 2'd3
  } pool_e;

  typedef enum logic [1:0] {
    OutFp32 = 2'd0,
    OutBf16 = 2'd1,
    OutFp16 = 2'd2
  } out_fmt_e;

  typedef enum logic [1:0] {
    OpForward  = 2'd0,
    OpBackward = 2'd1
  } op_e;

  typedef enum logic [7:0] {
    StatusOk          = 8'h00,
    StatusDescError   = 8'h01,
    StatusOffsetOrder = 8'h02,
    StatusBagTooLong  = 8'h03,
    StatusOutOfRange  = 8'h04,
    StatusReadError   = 8'h05,
    StatusAborted     = 8'h06,
    StatusWriteError  = 8'h07
  } status_e;

  // Descriptor in memory: 128 bytes, little endian
  localparam int unsigned DescBytes = 128;
  localparam int unsigned DescBeats = DescBytes * 8 / IdxDataW;
  localparam int unsigned CplBytes = 16;

  typedef struct packed {
    logic [31:0] reserved_7c;
    logic [31:0] reserved_78;
    logic [31:0] reserved_74;
    logic [31:0] reserved_70;
    logic [31:0] reserved_6c;
    logic [31:0] reserved_68;
    logic [63:0] state_base;
    logic [31:0] reserved_5c;
    logic [31:0] eps;
    logic [31:0] lr;
    logic [31:0] grad_stride;
    logic [63:0] grad_base;
    logic [27:0] reserved_44;
    logic        cache_invalidate;
    logic        cache_no_alloc;
    logic        table_bf16;
    logic        adagrad;
    logic [31:0] out_stride;
    logic [63:0] out_base;
    logic [63:0] weights_addr;
    logic [63:0] indices_addr;
    logic [63:0] offsets_addr;
    logic [63:0] pad_index;
    logic [31:0] bag_count;
    logic        irq_en;
    logic [1:0]  op;
    logic        bounds_abort;
    logic [3:0]  log2_chunk;
    logic [1:0]  out_fmt;
    logic [1:0]  pool;
    logic        pad_en;
    logic        weights_en;
    logic        index64;
    logic        offset64;
    logic        reserved_0f;
    logic [2:0]  row_fmt;
    logic [0:0]  reserved_0b;
    logic [10:0] dim;
    logic [31:0] row_stride;
    logic [31:0] row_count;
    logic [63:0] table_base;
  } desc_t;

  // Completion record in memory: 16 bytes
  typedef struct packed {
    logic [31:0]         error_pos;
    logic [BagW-1:0]     error_bag;
    logic [BagW-1:0]     bags_emitted;
    logic [DescIdxW-1:0] desc_index;
    logic [6:0]          reserved_09;
    logic                zeroed;
    status_e             status;
  } cpl_rec_t;

  // Job table entry, valid from admission until the completion record is written
  typedef struct packed {
    logic [RingW-1:0]    ring;
    logic [DescIdxW-1:0] desc_index;
    desc_t               desc;
  } job_t;

  // APB4
  typedef struct packed {
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [11:0] paddr;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
    logic [2:0]  pprot;
  } apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } apb_rsp_t;

  // AXI4 encodings
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;

  // 512-bit AXI4 read port for rows
  typedef struct packed {
    logic [RowIdW-1:0] id;
    logic [AddrW-1:0]  addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic [3:0]        cache;
    logic [2:0]        prot;
  } row_ar_t;

  typedef struct packed {
    logic [RowIdW-1:0]   id;
    logic [RowDataW-1:0] data;
    logic [1:0]          resp;
    logic                last;
  } row_r_t;

  typedef struct packed {
    row_ar_t ar;
    logic    ar_valid;
    logic    r_ready;
  } row_axi_req_t;

  typedef struct packed {
    logic   ar_ready;
    row_r_t r;
    logic   r_valid;
  } row_axi_rsp_t;

  // 128-bit AXI4 port for descriptors, completions, offsets, indices and weights
  typedef struct packed {
    logic [IdxIdW-1:0] id;
    logic [AddrW-1:0]  addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic [3:0]        cache;
    logic [2:0]        prot;
  } idx_ax_t;

  typedef struct packed {
    logic [IdxIdW-1:0]   id;
    logic [IdxDataW-1:0] data;
    logic [1:0]          resp;
    logic                last;
  } idx_r_t;

  typedef struct packed {
    logic [IdxDataW-1:0]   data;
    logic [IdxDataW/8-1:0] strb;
    logic                  last;
  } idx_w_t;

  typedef struct packed {
    logic [IdxIdW-1:0] id;
    logic [1:0]        resp;
  } idx_b_t;

  typedef struct packed {
    idx_ax_t aw;
    logic    aw_valid;
    idx_w_t  w;
    logic    w_valid;
    logic    b_ready;
    idx_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } idx_axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    idx_b_t b;
    logic   b_valid;
    logic   ar_ready;
    idx_r_t r;
    logic   r_valid;
  } idx_axi_rsp_t;

  // 128-bit port IDs, one per stream; the memory returns each stream in order
  localparam logic [IdxIdW-1:0] IdxIdDesc = 4'd0;
  localparam logic [IdxIdW-1:0] IdxIdOffsets = 4'd1;
  localparam logic [IdxIdW-1:0] IdxIdIndices = 4'd2;
  localparam logic [IdxIdW-1:0] IdxIdWeights = 4'd3;
  localparam logic [IdxIdW-1:0] IdxIdCpl = 4'd0;

  // 512-bit AXI4-Stream output (inference)
  typedef struct packed {
    logic [RingW-1:0] ring;
    logic             zeroed;
    logic [BagW-1:0]  bag;
  } axis_user_t;

  typedef struct packed {
    logic [RowDataW-1:0]   tdata;
    logic [RowDataW/8-1:0] tkeep;
    logic                  tlast;
    axis_user_t            tuser;
    logic                  tvalid;
  } axis_req_t;

  typedef struct packed {logic tready;} axis_rsp_t;

  // regs to idx: descriptor read and completion write
  typedef struct packed {
    logic [RingW-1:0] ring;
    logic [AddrW-1:0] addr;
  } desc_rd_t;

  typedef struct packed {
    logic [IdxDataW-1:0] data;
    logic                last;
    logic                err;
  } desc_beat_t;

  typedef struct packed {
    logic [AddrW-1:0] addr;
    cpl_rec_t         rec;
  } cpl_wr_t;

  // idx to split: bag stream, one END per job
  typedef struct packed {
    logic [JobW-1:0] job;
    logic            last;    // END entry: no bag, closes the job
    status_e         status;  // END: OK or the offset error
    logic [BagW-1:0] bag;     // bag sequence; END: bag count, or f on error
    logic [PosW-1:0] start;   // first index position of the bag
    logic [LenW-1:0] len;     // index count of the bag
  } bag_t;

  // split to merge: admission record in window order
  typedef enum logic [1:0] {
    AdmChunk = 2'd0,
    AdmEmpty = 2'd1,
    AdmEnd   = 2'd2
  } adm_kind_e;

  typedef struct packed {
    adm_kind_e         kind;
    logic [WinW-1:0]   win;
    logic [JobW-1:0]   job;
    logic [BagW-1:0]   bag;
    logic [ChunkW-1:0] chunk;      // chunk index within the bag
    logic [ChunkW-1:0] chunks;     // chunk count of the bag
    status_e           status;     // END: stop status
    logic [31:0]       error_pos;  // END: position of the stop in its bag
  } adm_t;

  // split to idx: index fetch for an admitted chunk, window order
  typedef struct packed {
    logic [WinW-1:0]     win;
    logic [JobW-1:0]     job;
    logic [BagW-1:0]     bag;
    logic [ChunkW-1:0]   chunk;
    logic [PosW-1:0]     start;  // first index position of the chunk
    logic [InChunkW-1:0] count;  // indices in the chunk, 1 to 4096
  } fetch_t;

  // split to idx: slot grant (or cancel) for a chunk whose first block is present
  typedef struct packed {
    logic [WinW-1:0]  win;
    logic             cancel;
    logic [PortW-1:0] port;
    logic [RedW-1:0]  reducer;
    logic [SlotW-1:0] slot;     // base slot of the group
  } grant_t;

  // idx to gather: up to four consecutive index entries of one chunk
  localparam int unsigned QuadEntries = 4;

  typedef struct packed {
    logic [RedW-1:0]        reducer;
    logic [SlotW-1:0]       slot;
    logic [WinW-1:0]        win;
    logic [JobW-1:0]        job;
    logic [BagW-1:0]        bag;
    logic [InChunkW-1:0]    pos;      // position in chunk of entry 0
    logic [2:0]             count;    // valid entries, 1 to 4
    logic                   last;     // the chunk's last entry is in this quad
    logic [3:0]             err;      // per entry: its index or weight read failed
    logic [3:0][IndexW-1:0] index;
    logic [3:0][FpW-1:0]    weight;
  } quad_t;

  // gather to rob: one read, or one entry without a read
  typedef enum logic [1:0] {
    RdRow  = 2'd0,  // row data read
    RdZero = 2'd1,  // out of range, zero policy: a row of +0
    RdEnd  = 2'd2,  // chunk end after trailing padding: no row
    RdErr  = 2'd3   // out of range (abort policy) or index read error: no row
  } rd_kind_e;

  typedef struct packed {
    rd_kind_e            kind;
    logic [AddrW-1:0]    addr;        // 64-byte aligned
    logic [7:0]          len;         // beats - 1
    logic                row_first;   // first read of the row
    logic                row_last;    // last read of the row
    logic                chunk_last;  // last row of the chunk
    logic [5:0]          offset;      // row start byte in its first beat
    logic [RedW-1:0]     reducer;
    logic [SlotW-1:0]    slot;
    logic [WinW-1:0]     win;
    logic [JobW-1:0]     job;
    logic [BagW-1:0]     bag;
    logic [InChunkW-1:0] pos;         // position in chunk
    status_e             status;      // RdErr: OutOfRange or ReadError
    logic [FpW-1:0]      weight;
    logic                upd;         // update unit read: plain bytes, delivered to update
  } rd_t;

  // Update unit reads on port 0: rd_t.win carries the hazard entry or gradient slot, rd_t.slot the
  // kind below, and the rob hands the beats to the update unit instead of a reducer
  localparam logic [SlotW-1:0] UpdRdGrad = 3'd0;
  localparam logic [SlotW-1:0] UpdRdRow = 3'd1;
  localparam logic [SlotW-1:0] UpdRdState = 3'd2;

  // rob to unpack: one beat of a row, or one no-read entry
  typedef struct packed {
    rd_kind_e            kind;
    logic                row_first;   // first beat of the row
    logic                row_last;    // last beat of the row
    logic                chunk_last;  // every beat or line of the chunk's last row
    status_e             status;      // ReadError on SLVERR or DECERR, or the entry's status
    logic [5:0]          offset;      // row start byte in its first beat
    logic [SlotW-1:0]    slot;
    logic [WinW-1:0]     win;
    logic [JobW-1:0]     job;
    logic [BagW-1:0]     bag;
    logic [InChunkW-1:0] pos;
    logic [FpW-1:0]      weight;
  } beat_t;

  // unpack to reduce: one vector line of L lanes
  typedef struct packed {
    rd_kind_e            kind;        // RdRow, RdZero (zeros), RdEnd, RdErr
    logic [LineW-1:0]    line;        // line within the row
    logic                row_last;    // last line of the row
    logic                chunk_last;  // every beat or line of the chunk's last row
    status_e             status;      // first error seen on this row or entry
    logic [SlotW-1:0]    slot;
    logic [WinW-1:0]     win;
    logic [JobW-1:0]     job;
    logic [BagW-1:0]     bag;
    logic [InChunkW-1:0] pos;
  } line_t;

  // reduce to merge: partial drain line
  typedef struct packed {
    logic [WinW-1:0]     win;
    logic [LineW-1:0]    line;
    logic                last;       // last line of the partial
    logic                empty;      // no non-padding row: no data, one record
    logic                zeroed;     // a zeroed out-of-range row was counted
    logic [InChunkW-1:0] count;      // non-padding rows of the chunk, on the last line
    status_e             status;     // first error of the chunk, on the last line
    logic [InChunkW-1:0] error_pos;  // its position in the chunk
  } drain_t;

  // reduce to split: slot group returned
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [1:0]       log2_group;
  } slot_free_t;

  // error stop reported to split
  typedef struct packed {
    logic [JobW-1:0] job;
    logic [BagW-1:0] bag;
    status_e         status;
  } stop_t;

  // merge to post: pooled line in bag order, or a job end token
  typedef struct packed {
    logic             job_end;    // token: no data
    logic [JobW-1:0]  job;
    logic [BagW-1:0]  bag;
    logic [LineW-1:0] line;
    logic             last;       // last line of the bag
    logic             zeroed;
    logic [LenW-1:0]  count;      // non-padding rows of the bag, on every line
    status_e          status;     // token: job status
    logic [BagW-1:0]  error_bag;  // token
    logic [31:0]      error_pos;  // token
    logic [BagW-1:0]  bags;       // token: bags emitted
  } pooled_t;

  // post to out: one output beat, or a job end token
  typedef struct packed {
    logic                  job_end;
    logic [JobW-1:0]       job;
    logic [BagW-1:0]       bag;
    logic                  last;
    logic                  zeroed;
    logic [RowDataW/8-1:0] keep;
    status_e               status;
    logic [BagW-1:0]       error_bag;
    logic [31:0]           error_pos;
    logic [BagW-1:0]       bags;
  } obeat_t;

  // out to regs: job done, every output beat accepted
  typedef struct packed {
    logic [JobW-1:0] job;
    status_e         status;
    logic            zeroed;
    logic [BagW-1:0] bags;
    logic [BagW-1:0] error_bag;
    logic [31:0]     error_pos;
  } done_t;

  // 512-bit AXI4 write port (training)
  typedef struct packed {
    logic [WrIdW-1:0] id;
    logic [AddrW-1:0] addr;
    logic [7:0]       len;
    logic [2:0]       size;
    logic [1:0]       burst;
    logic [3:0]       cache;
    logic [2:0]       prot;
  } wr_aw_t;

  typedef struct packed {
    logic [RowDataW-1:0]   data;
    logic [RowDataW/8-1:0] strb;
    logic                  last;
  } wr_w_t;

  typedef struct packed {
    logic [WrIdW-1:0] id;
    logic [1:0]       resp;
  } wr_b_t;

  typedef struct packed {
    wr_aw_t aw;
    logic   aw_valid;
    wr_w_t  w;
    logic   w_valid;
    logic   b_ready;
  } wr_axi_req_t;

  typedef struct packed {
    logic  aw_ready;
    logic  w_ready;
    wr_b_t b;
    logic  b_valid;
  } wr_axi_rsp_t;

  // Write client to the write port: one command, then its data beats in memory layout (byte n of
  // beat k lands at (addr & ~63) + 64k + n); the port derives the strobes from addr and bytes
  typedef struct packed {
    logic [AddrW-1:0]    addr;
    logic [WrBytesW-1:0] bytes;  // 1 to 4,096
    logic [WrTagW-1:0]   tag;
  } wcmd_t;

  // A poisoned beat holds bytes computed from a failed read and is sent without strobes
  typedef struct packed {
    logic [RowDataW-1:0] data;
    logic                last;
    logic                poison;
  } wdata_t;

  // One response per command, after the responses of all its bursts
  typedef struct packed {
    logic [WrTagW-1:0] tag;
    logic              err;  // SLVERR or DECERR on any burst of the command
  } wresp_t;

  // Hot-row cache: side bits of a row read, from its job
  typedef struct packed {
    logic lookup;  // the cache applies: look the read up
    logic alloc;   // lines that miss may be allocated
  } cache_ar_t;

  // Pin window: lines [base, base + lines) are pinned when allocated
  typedef struct packed {
    logic             enable;
    logic [AddrW-1:6] base;    // line address
    logic [31:0]      lines;
  } pin_window_t;

  typedef struct packed {
    logic                         enable;
    pin_window_t [PinWindows-1:0] pin;
  } cache_ctrl_t;

  // One-cycle commands from CACHE_CMD; invalidate also when enable is cleared or before a job
  typedef struct packed {
    logic invalidate;
    logic unpin;
    logic clear;
  } cache_cmd_t;

  typedef struct packed {
    logic [CacheCntW-1:0] lookups;        // lines looked up
    logic [CacheCntW-1:0] hits;           // beats served from the data RAM
    logic [CacheCntW-1:0] pin_overflows;  // window lines allocated unpinned
  } cache_cnt_t;

  // Write port to every cache: one written burst, at its write response
  typedef struct packed {
    logic [AddrW-1:6] line;  // first line of the burst
    logic [7:0]       len;   // lines - 1, as AWLEN
  } snoop_t;

  // idx to update: backward index positions in batch order
  typedef enum logic [1:0] {
    BwdIndex = 2'd0,  // one index position
    BwdEmpty = 2'd1,  // a bag without index positions
    BwdEnd   = 2'd2   // closes the job
  } bwd_kind_e;

  typedef struct packed {
    bwd_kind_e         kind;
    logic [JobW-1:0]   job;
    logic [BagW-1:0]   bag;       // END: bag count, or the bag of the offset error
    logic [31:0]       pos;       // position within the bag
    logic              bag_last;  // last position of its bag
    logic [LenW-1:0]   count;     // mean pooling: non-padding positions of the bag
    logic              err;       // the position's index or weight read failed
    status_e           status;    // END: OK or the offset error
    logic [IndexW-1:0] index;
    logic [FpW-1:0]    weight;
  } bwd_t;

  // Register map (byte addresses)
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegBuild0 = 12'h008;
  localparam logic [11:0] RegBuild1 = 12'h00C;
  localparam logic [11:0] RegIrqSummary = 12'h010;
  localparam logic [11:0] RegBuild2 = 12'h014;
  localparam logic [11:0] RegCacheCtrl = 12'h020;
  localparam logic [11:0] RegCacheCmd = 12'h024;
  localparam logic [11:0] RegPinBase = 12'h040;
  localparam logic [11:0] RegPinStride = 12'h010;
  localparam logic [11:0] RegCacheCntBase = 12'h080;
  localparam logic [11:0] RegCacheCntStride = 12'h010;
  localparam logic [11:0] RegRingBase = 12'h100;
  localparam logic [11:0] RegRingStride = 12'h040;

  localparam logic [5:0] RingCtrl = 6'h00;
  localparam logic [5:0] RingStatus = 6'h04;
  localparam logic [5:0] RingDescBaseLo = 6'h08;
  localparam logic [5:0] RingDescBaseHi = 6'h0C;
  localparam logic [5:0] RingDescSize = 6'h10;
  localparam logic [5:0] RingDescTail = 6'h14;
  localparam logic [5:0] RingDescHead = 6'h18;
  localparam logic [5:0] RingCplBaseLo = 6'h1C;
  localparam logic [5:0] RingCplBaseHi = 6'h20;
  localparam logic [5:0] RingCplSize = 6'h24;
  localparam logic [5:0] RingCplHead = 6'h28;
  localparam logic [5:0] RingCplTail = 6'h2C;
  localparam logic [5:0] RingIrqStatus = 6'h30;
  localparam logic [5:0] RingErrStatus = 6'h34;
  localparam logic [5:0] RingErrBag = 6'h38;
  localparam logic [5:0] RingErrPos = 6'h3C;

  localparam logic [31:0] IdValue = 32'h4355_534C;
  localparam logic [15:0] VersionMajor = 16'd1;
  localparam logic [15:0] VersionMinor = 16'd2;
  localparam logic [31:0] VersionValue = {VersionMajor, VersionMinor};

  // Ring control and status bits
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlAbort = 1;
  localparam int unsigned CtrlIrqEnable = 2;
  localparam int unsigned StatusHalted = 0;
  localparam int unsigned StatusBusy = 1;
  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqError = 1;
  localparam int unsigned IrqHalted = 2;

  // Pin window registers, offset within the window
  localparam logic [3:0] PinBaseLo = 4'h0;
  localparam logic [3:0] PinBaseHi = 4'h4;
  localparam logic [3:0] PinLines = 4'h8;
  localparam logic [3:0] PinCtrl = 4'hC;

  // Cache counter registers, offset within the port's group
  localparam logic [3:0] CacheCntLookups = 4'h0;
  localparam logic [3:0] CacheCntHits = 4'h4;
  localparam logic [3:0] CacheCntOverflows = 4'h8;

  // CACHE_CTRL and CACHE_CMD bits
  localparam int unsigned CacheCtrlEnable = 0;
  localparam int unsigned CacheCmdInvalidate = 0;
  localparam int unsigned CacheCmdUnpin = 1;
  localparam int unsigned CacheCmdClear = 2;

  // Canonical NaNs
  localparam logic [31:0] Fp32QNaN = 32'h7FC0_0000;
  localparam logic [15:0] Fp16QNaN = 16'h7E00;
  localparam logic [15:0] Bf16QNaN = 16'h7FC0;

  // Row bytes of a row of dim elements
  function automatic logic [DimW+2:0] row_bytes(logic [2:0] fmt, logic [DimW-1:0] dim);
    unique case (fmt)
      RowFp32: return {1'b0, dim, 2'b00};
      RowFp16, RowBf16: return {2'b00, dim, 1'b0};
      RowInt8: return {2'b00, dim} + 4;
      RowE4m3, RowE5m2: return {3'b000, dim};
      default: return {3'b000, dim[DimW-1:1]} + dim[0] + 4;
    endcase
  endfunction

  // Row formats of one byte an element, which take the byte path of unpack
  function automatic logic fmt_fp8(logic [2:0] fmt);
    return fmt == RowE4m3 || fmt == RowE5m2;
  endfunction

endpackage
