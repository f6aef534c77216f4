// Chunk admission and splitting

module cur_split #(
    parameter cur_pkg::cfg_t Cfg = cur_pkg::CfgDefault
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  cur_pkg::job_t       [     Cfg.jobs-1:0]                     job_table_i,
    input  logic                [     Cfg.jobs-1:0]                     abort_i,
    input  logic                                                        bag_valid_i,
    output logic                                                        bag_ready_o,
    input  cur_pkg::bag_t                                               bag_i,
    output logic                                                        fetch_valid_o,
    input  logic                                                        fetch_ready_i,
    output cur_pkg::fetch_t                                             fetch_o,
    input  logic                                                        ready_valid_i,
    output logic                                                        ready_ready_o,
    input  logic                [cur_pkg::WinW-1:0]                     ready_win_i,
    output logic                                                        grant_valid_o,
    input  logic                                                        grant_ready_i,
    output cur_pkg::grant_t                                             grant_o,
    output logic                                                        adm_valid_o,
    input  logic                                                        adm_ready_i,
    output cur_pkg::adm_t                                               adm_o,
    output logic                                                        skip_valid_o,
    input  logic                                                        skip_ready_i,
    output logic                [cur_pkg::WinW-1:0]                     skip_win_o,
    input  logic                                                        win_free_i,
    input  logic                [             15:0]                     blocks_freed_i,
    input  logic                [ Cfg.reducers-1:0]                     slot_free_valid_i,
    input  cur_pkg::slot_free_t [ Cfg.reducers-1:0]                     slot_free_i,
    input  logic                [ Cfg.reducers-1:0]                     line_done_i,
    input  logic                [    Cfg.ports-1:0]                     stop_valid_i,
    input  cur_pkg::stop_t      [    Cfg.ports-1:0]                     stop_i,
    input  logic                [    Cfg.ports-1:0]                     issued_valid_i,
    input  logic                [    Cfg.ports-1:0][ cur_pkg::RedW-1:0] issued_reducer_i,
    input  logic                [    Cfg.ports-1:0][cur_pkg::SlotW-1:0] issued_slot_i
);

  import cur_pkg::*;

  // Descriptors and bag entries carry fields that other units use
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned JobIdxW = (Cfg.jobs > 1) ? $clog2(Cfg.jobs) : 1;
  localparam int unsigned J = MaxJobs;
  localparam int unsigned P = Cfg.ports;
  localparam int unsigned Windows = Cfg.window;
  localparam int unsigned WinCreditW = $clog2(Windows + 1);
  localparam int unsigned MergeBlocks = merge_blocks(Cfg);
  localparam int unsigned BlockCreditW = $clog2(MergeBlocks + 1);
  localparam int unsigned BlockLog2 = $clog2(MergeBlockLines * Cfg.lanes);
  localparam int unsigned FifoDepth = 2;

  typedef struct packed {
    logic [JobW-1:0]     job;
    logic [BagW-1:0]     bag;
    logic [InChunkW-1:0] count;
  } win_info_t;

  // Track stops per job slot
  logic    [MaxJobs-1:0]           abort_any;
  logic    [      J-1:0]           stop_q;
  logic    [      J-1:0][BagW-1:0] stop_bag_q;
  status_e [      J-1:0]           stop_status_q;
  logic    [      J-1:0]           open_q;

  assign abort_any = MaxJobs'(abort_i);

  // Load the current bag entry
  logic               cur_valid_q;
  bag_t               cur_q;
  logic  [ChunkW-1:0] cur_chunk_q;
  logic  [ChunkW-1:0] cur_chunks_q;
  logic  [  PosW-1:0] cur_pos_q;
  logic  [  LenW-1:0] cur_left_q;
  logic               cur_done;
  desc_t              cur_desc;
  desc_t              head_desc;
  logic  [    LenW:0] head_chunks;

  assign cur_desc = job_table_i[JobIdxW'(cur_q.job)].desc;
  assign head_desc = job_table_i[JobIdxW'(bag_i.job)].desc;
  assign bag_ready_o = !cur_valid_q || cur_done;
  assign head_chunks = ({1'b0, bag_i.len} + (LenW + 1)'((1 << head_desc.log2_chunk) - 1))
      >> head_desc.log2_chunk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
    end else if (bag_ready_o) begin
      cur_valid_q <= bag_valid_i;
    end
  end

  // Admit in window order against credits
  logic   [  WinCreditW-1:0] win_credit_q;
  logic   [BlockCreditW-1:0] block_credit_q;
  logic   [        WinW-1:0] win_q;
  logic   [          DimW:0] chunk_blocks;
  logic                      stopped;
  logic                      admit;
  logic                      admit_chunk;
  adm_t                      adm_in;
  fetch_t                    fetch_in;
  logic                      adm_room;
  logic                      fetch_room;
  logic   [    InChunkW-1:0] chunk_count;
  logic   [        LenW-1:0] chunk_size;

  assign chunk_blocks = (DimW + 1)'((12'(cur_desc.dim) + 12'((1 << BlockLog2) - 1)) >> BlockLog2);
  assign stopped      = stop_q[cur_q.job] && open_q[cur_q.job];
  assign chunk_size   = LenW'(1) << cur_desc.log2_chunk;
  assign chunk_count  = (cur_left_q > chunk_size) ? InChunkW'(chunk_size) : InChunkW'(cur_left_q);

  always_comb begin
    admit         = 1'b0;
    admit_chunk   = 1'b0;
    cur_done      = 1'b0;
    adm_in        = '0;
    adm_in.win    = win_q;
    adm_in.job    = cur_q.job;
    adm_in.bag    = cur_q.bag;
    adm_in.chunk  = cur_chunk_q;
    adm_in.chunks = cur_chunks_q;
    adm_in.status = StatusOk;
    if (cur_valid_q) begin
      if (cur_q.last) begin
        // One end entry closes the job, with the stop if there was one
        adm_in.kind = AdmEnd;
        if (stopped) begin
          adm_in.status = stop_status_q[cur_q.job];
          adm_in.bag    = stop_bag_q[cur_q.job];
        end else begin
          adm_in.status = cur_q.status;
          adm_in.bag    = (cur_q.status == StatusOk) ? '0 : cur_q.bag;
        end
        admit    = adm_room && (win_credit_q != '0);
        cur_done = admit;
      end else if (stopped) begin
        cur_done = 1'b1;
      end else if (cur_q.len == '0) begin
        adm_in.kind   = AdmEmpty;
        adm_in.chunks = '0;
        admit         = adm_room && (win_credit_q != '0);
        cur_done      = admit;
      end else begin
        adm_in.kind = AdmChunk;
        admit = adm_room && fetch_room && (win_credit_q != '0)
            && (block_credit_q >= BlockCreditW'(chunk_blocks));
        admit_chunk = admit;
        cur_done = admit && (cur_chunk_q == cur_chunks_q - 1'b1);
      end
    end
  end

  assign fetch_in.win   = win_q;
  assign fetch_in.job   = cur_q.job;
  assign fetch_in.bag   = cur_q.bag;
  assign fetch_in.chunk = cur_chunk_q;
  assign fetch_in.start = cur_pos_q;
  assign fetch_in.count = chunk_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_credit_q   <= WinCreditW'(Windows);
      block_credit_q <= BlockCreditW'(MergeBlocks);
      win_q          <= '0;
    end else begin
      win_credit_q <= win_credit_q - WinCreditW'(admit) + WinCreditW'(win_free_i);
      block_credit_q <= block_credit_q - (admit_chunk ? BlockCreditW'(chunk_blocks) : '0)
          + BlockCreditW'(blocks_freed_i);
      if (admit) win_q <= win_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bag_valid_i && bag_ready_o) begin
      cur_q        <= bag_i;
      cur_chunk_q  <= '0;
      cur_chunks_q <= ChunkW'(head_chunks);
      cur_pos_q    <= bag_i.start;
      cur_left_q   <= bag_i.len;
    end else if (admit_chunk) begin
      cur_chunk_q <= cur_chunk_q + 1'b1;
      cur_pos_q   <= cur_pos_q + PosW'(chunk_size);
      cur_left_q  <= cur_left_q - LenW'(chunk_count);
    end
  end

  // Record stops; a software abort stops at the first bag not fully admitted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= '0;
      open_q <= '0;
    end else begin
      for (int j = 0; j < J; j++) begin
        logic               hit;
        logic    [BagW-1:0] bag;
        status_e            status;
        logic               opening;
        opening = cur_valid_q && (cur_q.job == JobW'(j)) && !open_q[j];
        hit     = stop_q[j] && !opening;
        bag     = stop_bag_q[j];
        status  = stop_status_q[j];
        for (int p = 0; p < P; p++) begin
          if (stop_valid_i[p] && (stop_i[p].job == JobW'(j)) && (!hit || (stop_i[p].bag < bag)))
          begin
            hit    = 1'b1;
            bag    = stop_i[p].bag;
            status = stop_i[p].status;
          end
        end
        // Skip a bag whose last chunk is admitted in this cycle, and the end entry, because
        // both have already started and the abort must land on the next bag or not at all
        if (cur_valid_q && (cur_q.job == JobW'(j)) && abort_any[j] && !cur_q.last && !cur_done
            && !hit) begin
          hit    = 1'b1;
          bag    = cur_q.bag;
          status = StatusAborted;
        end
        stop_q[j]        <= hit;
        stop_bag_q[j]    <= bag;
        stop_status_q[j] <= status;
        if (admit && (adm_in.kind == AdmEnd) && (cur_q.job == JobW'(j))) begin
          open_q[j] <= 1'b0;
        end else if (opening) begin
          open_q[j] <= 1'b1;
        end
      end
    end
  end

  // Send admissions to merge and fetches to idx
  cur_fifo #(
      .data_t(adm_t),
      .Depth (FifoDepth)
  ) u_adm_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (admit),
      .in_ready_o (adm_room),
      .in_data_i  (adm_in),
      .out_valid_o(adm_valid_o),
      .out_ready_i(adm_ready_i),
      .out_data_o (adm_o),
      .count_o    ()
  );

  cur_fifo #(
      .data_t(fetch_t),
      .Depth (FifoDepth)
  ) u_fetch_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (admit_chunk),
      .in_ready_o (fetch_room),
      .in_data_i  (fetch_in),
      .out_valid_o(fetch_valid_o),
      .out_ready_i(fetch_ready_i),
      .out_data_o (fetch_o),
      .count_o    ()
  );

  // Place chunks whose first block is present
  win_info_t win_info;

  assign win_info.job   = cur_q.job;
  assign win_info.bag   = cur_q.bag;
  assign win_info.count = chunk_count;

  cur_split_grant #(
      .Cfg   (Cfg),
      .info_t(win_info_t)
  ) u_grant (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_table_i      (job_table_i),
      .stop_i           (stop_q),
      .stop_bag_i       (stop_bag_q),
      .info_write_i     (admit_chunk),
      .info_win_i       (win_q),
      .info_i           (win_info),
      .ready_valid_i    (ready_valid_i),
      .ready_ready_o    (ready_ready_o),
      .ready_win_i      (ready_win_i),
      .grant_valid_o    (grant_valid_o),
      .grant_ready_i    (grant_ready_i),
      .grant_o          (grant_o),
      .skip_valid_o     (skip_valid_o),
      .skip_ready_i     (skip_ready_i),
      .skip_win_o       (skip_win_o),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_i      (slot_free_i),
      .line_done_i      (line_done_i),
      .issued_valid_i   (issued_valid_i),
      .issued_reducer_i (issued_reducer_i),
      .issued_slot_i    (issued_slot_i)
  );

  /* verilator lint_on PINCONNECTEMPTY */
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_blocks_freed_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) blocks_freed_i <= 16'(MergeBlocks));

  a_win_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_credit_q <= WinCreditW'(Windows));

  a_block_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_credit_q <= BlockCreditW'(MergeBlocks));

  a_win_free_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      win_free_i |-> win_credit_q != WinCreditW'(Windows));

  a_entries_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit |=> open_q[$past(
      cur_q.job
  )] || $past(
      adm_in.kind == AdmEnd
  ));

  a_end_closes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit && (adm_in.kind == AdmEnd) |=> !open_q[$past(
      cur_q.job
  )]);

  a_adm_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adm_valid_o && !adm_ready_i |=> adm_valid_o && $stable(
      adm_o
  ));

  a_fetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_valid_o && !fetch_ready_i |=> fetch_valid_o && $stable(
      fetch_o
  ));

  a_bag_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bag_valid_i && !bag_ready_o |=> bag_valid_i && $stable(
      bag_i
  ));

  a_chunk_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit_chunk |-> (chunk_count != '0) && (cur_chunk_q < cur_chunks_q));

  // Track the bag whose admission finished last cycle
  logic            admitted_q;
  logic [JobW-1:0] admitted_job_q;
  logic [BagW-1:0] admitted_bag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admitted_q     <= 1'b0;
      admitted_job_q <= '0;
      admitted_bag_q <= '0;
    end else begin
      admitted_q     <= admit && cur_done && !cur_q.last;
      admitted_job_q <= cur_q.job;
      admitted_bag_q <= cur_q.bag;
    end
  end

  a_abort_not_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admitted_q |-> !(stop_q[admitted_job_q] && (stop_status_q[admitted_job_q] == StatusAborted)
      && (stop_bag_q[admitted_job_q] == admitted_bag_q)));

  initial assert (Cfg.merge_words >= MergeStackDepth * MaxDim);
`endif

endmodule
