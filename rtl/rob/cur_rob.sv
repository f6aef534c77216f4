// Row reorder buffer

module cur_rob #(
    parameter cur_pkg::cfg_t Cfg       = cur_pkg::CfgDefault,
    parameter int unsigned   Port      = 0,
    parameter type           axi_req_t = cur_pkg::row_axi_req_t,
    parameter type           axi_rsp_t = cur_pkg::row_axi_rsp_t
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Only the row format, dimension and no-allocate bit of a job are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cur_pkg::job_t      [         Cfg.jobs-1:0] job_table_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       rd_valid_i,
    output logic                                       rd_ready_o,
    input  cur_pkg::rd_t                               rd_i,
    output axi_req_t                                   axi_req_o,
    output cur_pkg::cache_ar_t                         ar_side_o,
    input  axi_rsp_t                                   axi_rsp_i,
    output logic               [     Cfg.reducers-1:0] beat_valid_o,
    input  logic               [     Cfg.reducers-1:0] beat_ready_i,
    output cur_pkg::beat_t                             beat_o,
    output logic               [cur_pkg::RowDataW-1:0] beat_data_o,
    output logic                                       upd_beat_valid_o,
    input  logic                                       upd_beat_ready_i
);

  import cur_pkg::*;

  localparam int unsigned Reads = Cfg.reads;
  localparam int unsigned Beats = Cfg.rob_beats;
  localparam int unsigned IdW = $clog2(Reads);
  localparam int unsigned RedSelW = $clog2(Cfg.reducers);
  localparam int unsigned UsedW = IdW + 1;
  localparam int unsigned SlotAddrW = $clog2(Beats);
  localparam int unsigned BankWords = Beats / 2;
  localparam int unsigned BankAddrW = SlotAddrW - 1;
  localparam int unsigned FreeW = SlotAddrW + 1;
  localparam int unsigned BurstW = 6;
  localparam int unsigned RowBytesW = DimW + 3;
  // Beat of an INT8 or INT4 row that holds its scale: at most (63 + 1,024) / 64
  localparam int unsigned TailW = 5;
  localparam int unsigned MetaDepth = 4;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned HoldDepth = 2;
  localparam logic [2:0] AxiSize64 = 3'd6;
  localparam logic [3:0] AxiCacheNormal = 4'b0011;
  localparam bit UpdPort = (Port == 0);

  // Delivery fields of one read table entry
  typedef struct packed {
    rd_kind_e            kind;
    logic [BurstW-1:0]   len;
    logic                row_first;
    logic                row_last;
    logic                chunk_last;
    logic [5:0]          offset;
    logic [RedW-1:0]     reducer;
    logic [SlotW-1:0]    slot;
    logic [WinW-1:0]     win;
    logic [JobW-1:0]     job;
    logic [BagW-1:0]     bag;
    logic [InChunkW-1:0] pos;
    status_e             status;
    logic [FpW-1:0]      weight;
    logic                upd;         // update unit read
    logic                quant;       // INT8 or INT4 row
    logic [TailW-1:0]    tail_first;  // row beat holding the first byte of the scale
    logic                tail_two;    // scale and bias straddle two beats
  } meta_t;

  typedef struct packed {
    logic                upd;
    logic [RedW-1:0]     reducer;
    beat_t               beat;
    logic [RowDataW-1:0] data;
  } out_t;

  // AR with the cache's side bits
  typedef struct packed {
    row_ar_t   ar;
    cache_ar_t side;
  } ar_entry_t;

  localparam int unsigned MetaW = $bits(meta_t);

  // Select a job's descriptor without indexing past the table
  function automatic desc_t job_desc(job_t [Cfg.jobs-1:0] jobs, logic [JobW-1:0] job);
    desc_t desc;
    desc = '0;
    for (int j = 0; j < Cfg.jobs; j++) begin
      if (job == JobW'(j)) desc = jobs[j].desc;
    end
    return desc;
  endfunction

  // Allocate table entries and beats
  logic                 accept;
  logic                 is_row;
  logic                 is_upd;
  logic [    FreeW-1:0] need;
  logic [    UsedW-1:0] used_q;
  logic [    FreeW-1:0] beats_free_q;
  logic [      IdW-1:0] alloc_ptr_q;
  logic [SlotAddrW-1:0] beat_head_q;
  logic [SlotAddrW-1:0] base_q        [Reads];
  logic                 ar_in_ready;
  logic                 entry_done;
  logic                 beat_issue;
  logic [    FreeW-1:0] release_beats;

  assign is_row = (rd_i.kind == RdRow);
  assign is_upd = UpdPort && rd_i.upd;
  assign need = FreeW'(rd_i.len[BurstW-1:0]) + FreeW'(1);
  assign rd_ready_o = (used_q != UsedW'(Reads)) &&
      (!is_row || ((beats_free_q >= need) && ar_in_ready));
  assign accept = rd_valid_i && rd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q       <= '0;
      beats_free_q <= FreeW'(Beats);
      alloc_ptr_q  <= '0;
      beat_head_q  <= '0;
    end else begin
      used_q <= used_q + UsedW'(accept) - UsedW'(entry_done);
      beats_free_q <= beats_free_q - ((accept && is_row) ? need : '0) + release_beats;
      if (accept) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (accept && is_row) begin
        beat_head_q <= beat_head_q + SlotAddrW'(need);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && is_row) begin
      base_q[alloc_ptr_q] <= beat_head_q;
    end
  end

  // Locate the scale and bias of an INT8 or INT4 row
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                 rd_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [          2:0] rd_fmt;
  logic  [     DimW-1:0] rd_dim;
  logic  [RowBytesW-1:0] rd_data_bytes;
  logic  [RowBytesW-1:0] rd_tail_start;

  assign rd_desc = job_desc(job_table_i, rd_i.job);
  assign rd_fmt = rd_desc.row_fmt;
  assign rd_dim = rd_desc.dim;
  assign rd_data_bytes = (rd_fmt == RowInt8) ? RowBytesW'(rd_dim) :
      ((RowBytesW'(rd_dim) + 1'b1) >> 1);
  assign rd_tail_start = RowBytesW'(rd_i.offset) + rd_data_bytes;

  // Store the delivery fields
  meta_t rd_meta;

  always_comb begin
    rd_meta.kind       = rd_i.kind;
    rd_meta.len        = rd_i.len[BurstW-1:0];
    rd_meta.row_first  = rd_i.row_first;
    rd_meta.row_last   = rd_i.row_last;
    rd_meta.chunk_last = rd_i.chunk_last;
    rd_meta.offset     = rd_i.offset;
    rd_meta.reducer    = rd_i.reducer;
    rd_meta.slot       = rd_i.slot;
    rd_meta.win        = rd_i.win;
    rd_meta.job        = rd_i.job;
    rd_meta.bag        = rd_i.bag;
    rd_meta.pos        = rd_i.pos;
    rd_meta.status     = rd_i.status;
    rd_meta.weight     = rd_i.weight;
    rd_meta.upd        = is_upd;
    rd_meta.quant      = is_row && !is_upd && (rd_fmt inside {RowInt8, RowInt4});
    rd_meta.tail_first = TailW'(rd_tail_start >> 6);
    rd_meta.tail_two   = rd_tail_start[5:0] > 6'd60;
  end

  logic             meta_read;
  logic [  IdW-1:0] meta_ptr_q;
  logic [MetaW-1:0] meta_rdata;

  cur_ram_1r1w #(
      .Words(Reads),
      .Width(MetaW)
  ) u_meta_ram (
      .clk_i       (clk_i),
      .write_i     (accept),
      .write_addr_i(alloc_ptr_q),
      .wdata_i     (rd_meta),
      .read_i      (meta_read),
      .read_addr_i (meta_ptr_q),
      .rdata_o     (meta_rdata)
  );

  // Issue the read. Gradient reads of the update unit skip the cache, and a no-allocate job
  // still looks its lines up.
  ar_entry_t ar_in;
  ar_entry_t ar_out;
  logic      ar_valid;
  logic      ar_push;

  always_comb begin
    ar_in             = '0;
    ar_in.ar.id       = RowIdW'(alloc_ptr_q);
    ar_in.ar.addr     = rd_i.addr;
    ar_in.ar.len      = {2'b00, rd_i.len[BurstW-1:0]};
    ar_in.ar.size     = AxiSize64;
    ar_in.ar.burst    = AxiBurstIncr;
    ar_in.ar.cache    = AxiCacheNormal;
    ar_in.ar.prot     = '0;
    ar_in.side.lookup = !(is_upd && (rd_i.slot == UpdRdGrad));
    ar_in.side.alloc  = ar_in.side.lookup && !rd_desc.cache_no_alloc;
  end

  assign ar_push = accept && is_row;

  cur_fifo #(
      .data_t(ar_entry_t),
      .Depth (2)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_push),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_in),
      .out_valid_o(ar_valid),
      .out_ready_i(axi_rsp_i.ar_ready),
      .out_data_o (ar_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // Leave the fill level open because the ready output covers it
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Accept every R beat outside reset
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar       = ar_out.ar;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = rst_ni;
  end

  assign ar_side_o = ar_out.side;

  // Register the R beat
  logic                r0_valid_q;
  logic [  RowIdW-1:0] r0_id_q;
  logic [RowDataW-1:0] r0_data_q;
  logic                r0_err_q;
  logic                r0_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r0_valid_q <= 1'b0;
    end else begin
      r0_valid_q <= axi_rsp_i.r_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (axi_rsp_i.r_valid) begin
      r0_id_q   <= axi_rsp_i.r.id;
      r0_data_q <= axi_rsp_i.r.data;
      r0_err_q  <= axi_rsp_i.r.resp[1];
      r0_last_q <= axi_rsp_i.r.last;
    end
  end

  // Find the beat slot of the read
  logic [   BurstW-1:0] count_q    [Reads];
  logic [      IdW-1:0] r0_entry;
  logic                 r2_valid_q;
  logic [SlotAddrW-1:0] r2_slot_q;
  logic [ RowDataW-1:0] r2_data_q;
  logic                 r2_err_q;

  assign r0_entry = r0_id_q[IdW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Reads; i++) begin
        count_q[i] <= '0;
      end
      r2_valid_q <= 1'b0;
    end else begin
      if (r0_valid_q) begin
        count_q[r0_entry] <= r0_last_q ? '0 : count_q[r0_entry] + 1'b1;
      end
      r2_valid_q <= r0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r0_valid_q) begin
      r2_slot_q <= base_q[r0_entry] + SlotAddrW'(count_q[r0_entry]);
      r2_data_q <= r0_data_q;
      r2_err_q  <= r0_err_q;
    end
  end

  // Split the data buffer by beat parity
  logic [          1:0]                bank_read;
  logic [          1:0]                bank_full;
  logic [          1:0][ RowDataW-1:0] bank_rdata;
  logic [          1:0]                stored_valid;
  logic [          1:0][BankAddrW-1:0] stored_addr;
  logic [          1:0]                stored_err;
  logic [SlotAddrW-1:0]                rd_ptr_q;
  logic [SlotAddrW-1:0]                read_slot;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    cur_rob_bank #(
        .Words    (BankWords),
        .Width    (RowDataW),
        .HoldDepth(HoldDepth)
    ) u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .read_i        (bank_read[b]),
        .read_addr_i   (read_slot[SlotAddrW-1:1]),
        .rdata_o       (bank_rdata[b]),
        .write_valid_i (r2_valid_q && (r2_slot_q[0] == 1'(b))),
        .write_addr_i  (r2_slot_q[SlotAddrW-1:1]),
        .write_data_i  (r2_data_q),
        .write_err_i   (r2_err_q),
        .full_o        (bank_full[b]),
        .stored_valid_o(stored_valid[b]),
        .stored_addr_o (stored_addr[b]),
        .stored_err_o  (stored_err[b])
    );
  end

  // Track beats present in the banks
  logic [Beats-1:0] present_q;
  logic [Beats-1:0] beat_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
    end else begin
      for (int i = 0; i < Beats; i++) begin
        if (stored_valid[i%2] && (stored_addr[i%2] == BankAddrW'(i / 2))) begin
          present_q[i] <= 1'b1;
        end else if (beat_issue && (read_slot == SlotAddrW'(i))) begin
          present_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Beats; i++) begin
      if (stored_valid[i%2] && (stored_addr[i%2] == BankAddrW'(i / 2))) begin
        beat_err_q[i] <= stored_err[i%2];
      end
    end
  end

  // Prefetch entries in table order
  logic  [              UsedW-1:0] unread_q;
  logic                            meta_pending_q;
  logic                            meta_valid;
  logic                            meta_in_ready;
  meta_t                           meta_head;
  logic  [$clog2(MetaDepth+1)-1:0] meta_count;

  assign meta_read = (unread_q != '0) &&
      ((UsedW'(meta_count) + UsedW'(meta_pending_q)) < UsedW'(MetaDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unread_q       <= '0;
      meta_ptr_q     <= '0;
      meta_pending_q <= 1'b0;
    end else begin
      unread_q       <= unread_q + UsedW'(accept) - UsedW'(meta_read);
      meta_pending_q <= meta_read;
      if (meta_read) begin
        meta_ptr_q <= meta_ptr_q + 1'b1;
      end
    end
  end

  cur_fifo #(
      .data_t(meta_t),
      .Depth (MetaDepth)
  ) u_meta_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (meta_pending_q),
      .in_ready_o (meta_in_ready),
      .in_data_i  (meta_t'(meta_rdata)),
      .out_valid_o(meta_valid),
      .out_ready_i(entry_done),
      .out_data_o (meta_head),
      .count_o    (meta_count)
  );

  // Deliver beats in table order
  // A beat waits while its bank's holding buffer is full, because the bank must take a held write
  // that cycle. Same-parity bursts of returns would otherwise overflow the holding buffer.
  logic  [            BurstW-1:0] beat_idx_q;
  logic                           head_row;
  logic                           head_last_beat;
  logic                           out_credit;
  logic                           issue;
  logic  [$clog2(OutDepth+1)-1:0] out_count;
  logic                           d1_valid_q;
  logic                           d1_read_q;
  logic                           d1_upd_q;
  logic                           d1_bank_q;
  logic  [              RedW-1:0] d1_reducer_q;
  beat_t                          d1_beat_q;
  beat_t                          d0_beat;
  logic                           head_quant;
  logic                           quant_start;
  logic                           quant_done;
  logic                           first_in;
  logic  [             TailW-1:0] quant_offset;
  logic  [             TailW-1:0] quant_beats;
  logic                           quant_active_q;
  logic                           quant_body_q;
  logic  [             TailW-1:0] quant_offset_q;
  logic  [             TailW-1:0] quant_beats_q;

  assign head_row = (meta_head.kind == RdRow);
  assign head_last_beat = !head_row || (beat_idx_q == meta_head.len);
  assign out_credit = (3'(out_count) + 3'(d1_valid_q)) < 3'(OutDepth);
  assign issue          = meta_valid && out_credit &&
      (!head_row || (present_q[read_slot] && !bank_full[read_slot[0]] && first_in));
  assign beat_issue = issue && head_row;
  assign entry_done = issue && head_last_beat;
  assign bank_read[0] = beat_issue && !read_slot[0];
  assign bank_read[1] = beat_issue && read_slot[0];

  // Deliver INT8 and INT4 rows from the beats holding the scale and bias
  // The read pointer stays on the row's first beat until the whole row has gone, so no new read
  // lands on a waiting beat. A row split at a 4 KB page starts only once its first read has fully
  // arrived, because that read leaves the table after its count of deliveries, not its own beats.
  assign head_quant = head_row && meta_head.quant;
  assign quant_start = head_quant && !quant_active_q;
  assign quant_done = head_quant && meta_head.row_last && head_last_beat;
  assign quant_offset = quant_active_q ? quant_offset_q : meta_head.tail_first;
  assign quant_beats = quant_active_q ? quant_beats_q :
      (meta_head.tail_first + TailW'(meta_head.tail_two) + 1'b1);
  assign read_slot = head_quant ? (rd_ptr_q + SlotAddrW'(quant_offset)) : rd_ptr_q;
  assign first_in = !quant_start || meta_head.row_last ||
      present_q[rd_ptr_q+SlotAddrW'(meta_head.len)];

  always_comb begin
    release_beats = '0;
    if (beat_issue && !head_quant) release_beats = FreeW'(1);
    else if (beat_issue && quant_done) release_beats = FreeW'(quant_beats);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quant_active_q <= 1'b0;
      quant_body_q   <= 1'b0;
      quant_offset_q <= '0;
      quant_beats_q  <= '0;
    end else if (beat_issue && head_quant) begin
      quant_active_q <= !quant_done;
      quant_beats_q  <= quant_beats;
      if (quant_start && meta_head.tail_two) begin
        quant_body_q   <= 1'b0;
        quant_offset_q <= quant_offset + 1'b1;
      end else if (quant_start || !quant_body_q) begin
        quant_body_q   <= 1'b1;
        quant_offset_q <= '0;
      end else begin
        quant_offset_q <= quant_offset + 1'b1;
      end
    end
  end

  always_comb begin
    d0_beat.kind       = meta_head.kind;
    d0_beat.row_first  = meta_head.row_first && (!head_row || (beat_idx_q == '0));
    d0_beat.row_last   = meta_head.row_last && head_last_beat;
    d0_beat.chunk_last = meta_head.chunk_last;
    d0_beat.status     = (head_row && beat_err_q[read_slot]) ? StatusReadError : meta_head.status;
    d0_beat.offset     = meta_head.offset;
    d0_beat.slot       = meta_head.slot;
    d0_beat.win        = meta_head.win;
    d0_beat.job        = meta_head.job;
    d0_beat.bag        = meta_head.bag;
    d0_beat.pos        = meta_head.pos;
    d0_beat.weight     = meta_head.weight;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q   <= '0;
      beat_idx_q <= '0;
      d1_valid_q <= 1'b0;
    end else begin
      rd_ptr_q <= rd_ptr_q + SlotAddrW'(release_beats);
      if (entry_done) begin
        beat_idx_q <= '0;
      end else if (beat_issue) begin
        beat_idx_q <= beat_idx_q + 1'b1;
      end
      d1_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      d1_read_q    <= head_row;
      d1_upd_q     <= meta_head.upd;
      d1_bank_q    <= read_slot[0];
      d1_reducer_q <= meta_head.reducer;
      d1_beat_q    <= d0_beat;
    end
  end

  // Queue delivered beats and route them by reducer, or to the update unit
  out_t d1_out;
  out_t out_head;
  logic out_valid;
  logic out_pop;
  logic out_in_ready;

  always_comb begin
    d1_out.upd     = d1_upd_q;
    d1_out.reducer = d1_reducer_q;
    d1_out.beat    = d1_beat_q;
    d1_out.data    = d1_read_q ? bank_rdata[d1_bank_q] : '0;
  end

  cur_fifo #(
      .data_t(out_t),
      .Depth (OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (d1_valid_q),
      .in_ready_o (out_in_ready),
      .in_data_i  (d1_out),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign out_pop = out_valid &&
      (out_head.upd ? upd_beat_ready_i : beat_ready_i[out_head.reducer[RedSelW-1:0]]);
  assign beat_o = out_head.beat;
  assign beat_data_o = out_head.data;

  always_comb begin
    beat_valid_o = '0;
    beat_valid_o[out_head.reducer[RedSelW-1:0]] = out_valid && !out_head.upd;
  end

  assign upd_beat_valid_o = out_valid && out_head.upd;

`ifndef SYNTHESIS
  // Reference state for the checks below
  logic [Reads-1:0]  outstanding_q;
  logic [BurstW-1:0] burst_len_q   [Reads];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int i = 0; i < Reads; i++) begin
        if (ar_push && (alloc_ptr_q == IdW'(i))) begin
          outstanding_q[i] <= 1'b1;
        end else if (r0_valid_q && r0_last_q && (r0_entry == IdW'(i))) begin
          outstanding_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_push) begin
      burst_len_q[alloc_ptr_q] <= rd_i.len[BurstW-1:0];
    end
  end

  initial assert (Beats == 2 * BankWords && (Reads & (Reads - 1)) == 0);

  a_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i && !rd_ready_o |=> rd_valid_i && $stable(
      rd_i
  ));

  a_rd_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i && (rd_i.kind == RdRow) |-> rd_i.len < 8'd64);

  if (!UpdPort) begin : g_no_upd
    a_rd_no_upd :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> !rd_i.upd);
  end

  a_rd_reducer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i && !rd_i.upd |-> (32'(rd_i.reducer) < Cfg.reducers) &&
      ((Cfg.reducers >= Cfg.ports) ? (32'(rd_i.reducer) % Cfg.ports == Port)
                                   : (Port % Cfg.reducers == 32'(rd_i.reducer))));

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ));

  a_ar_side_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> $stable(
      ar_side_o
  ));

  a_ar_id_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_push |-> !outstanding_q[alloc_ptr_q]);

  a_rready_high :
  assert property (@(posedge clk_i) rst_ni |-> axi_req_o.r_ready);

  a_rready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !axi_req_o.r_ready && !axi_req_o.ar_valid);

  a_r_id_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r0_valid_q |-> (32'(r0_id_q) < Reads) && outstanding_q[r0_entry]);

  a_r_last_at_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r0_valid_q |-> (r0_last_q == (count_q[r0_entry] == burst_len_q[r0_entry])));

  a_table_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      used_q <= UsedW'(Reads) && unread_q <= used_q && beats_free_q <= FreeW'(Beats));

  a_table_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_done |-> used_q != '0);

  a_store_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stored_valid[0] |-> !present_q[{
    stored_addr[0], 1'b0
  }]);

  a_store_free_slot_odd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stored_valid[1] |-> !present_q[{
    stored_addr[1], 1'b1
  }]);

  a_meta_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) meta_pending_q |-> meta_in_ready);

  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d1_valid_q |-> out_in_ready);

  // Beats delivered in the current INT row
  logic [TailW-1:0] quant_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quant_count_q <= '0;
    end else if (beat_issue && head_quant) begin
      quant_count_q <= quant_done ? '0 : quant_count_q + 1'b1;
    end
  end

  a_quant_start_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      meta_valid && quant_start |-> meta_head.row_first);

  a_quant_row_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      meta_valid && quant_active_q |-> head_quant);

  a_quant_row_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_issue && quant_done |-> quant_count_q + 1'b1 == quant_beats);

  a_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid && !out_pop |=> out_valid && $stable(
      beat_o
  ) && $stable(
      beat_data_o
  ) && $stable(
      beat_valid_o
  ) && $stable(
      upd_beat_valid_o
  ));
`endif

endmodule
