// Gradient buffer

module cur_update_grad #(
    parameter cur_pkg::cfg_t Cfg = cur_pkg::CfgTraining
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  cur_pkg::job_t           [                 Cfg.jobs-1:0] job_table_i,
    input  logic                                                    load_valid_i,
    output logic                                                    load_ready_o,
    input  cur_update_pkg::gload_t                                  load_i,
    output logic                                                    ready_valid_o,
    input  logic                                                    ready_ready_i,
    output cur_update_pkg::gready_t                                 ready_o,
    input  logic                                                    free_valid_i,
    input  logic                    [cur_update_pkg::GradSlotW-1:0] free_slot_i,
    output logic                                                    rd_valid_o,
    input  logic                                                    rd_ready_i,
    output cur_pkg::rd_t                                            rd_o,
    input  logic                                                    beat_valid_i,
    output logic                                                    beat_ready_o,
    // Gradient beats use only their row flags, offset, status, slot and job
    /* verilator lint_off UNUSEDSIGNAL */
    input  cur_pkg::beat_t                                          beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    [        cur_pkg::RowDataW-1:0] beat_data_i,
    input  logic                                                    row_line_valid_i,
    output logic                                                    row_line_ready_o,
    input  cur_update_pkg::gline_t                                  row_line_i,
    output logic                                                    row_gline_valid_o,
    output logic                    [cur_update_pkg::LineDataW-1:0] row_gline_data_o,
    input  logic                                                    sum_line_valid_i,
    output logic                                                    sum_line_ready_o,
    input  cur_update_pkg::gline_t                                  sum_line_i,
    output logic                                                    sum_gline_valid_o,
    output logic                    [cur_update_pkg::LineDataW-1:0] sum_gline_data_o
);

  import cur_pkg::*;
  import cur_update_pkg::*;

  localparam int unsigned JobIdxW = (Cfg.jobs > 1) ? $clog2(Cfg.jobs) : 1;
  localparam int unsigned SlotPtrW = GradSlotW + 1;
  localparam int unsigned LineCountW = RowLineW + 1;
  localparam int unsigned UsedW = GradLineW + 1;
  localparam int unsigned PageBits = 12;
  localparam int unsigned BeatBits = 6;
  localparam int unsigned Banks = 2;
  localparam int unsigned BankWords = GradLines / Banks;
  localparam int unsigned BankAddrW = GradLineW - 1;
  localparam int unsigned Ports = 2;
  localparam int unsigned WaitDepth = 2;
  localparam int unsigned PendDepth = 2;
  localparam logic [FpW-1:0] One = 32'h3F80_0000;

  typedef struct packed {
    logic [JobW-1:0]       job;
    logic [BagW-1:0]       bag;
    logic [AddrW-1:0]      addr;
    logic [PageBits:0]     end_byte;
    logic [LineCountW-1:0] lines;
    logic [LenW-1:0]       divisor;
  } waiting_t;

  typedef struct packed {
    logic [GradSlotW-1:0] slot;
    logic [JobW-1:0]      job;
    logic [BagW-1:0]      bag;
    logic [AddrW-1:0]     addr;
    logic [PageBits:0]    end_byte;
  } pend_t;

  // Slot table
  logic     [GradSlots-1:0][ GradLineW-1:0] base_q;
  logic     [GradSlots-1:0][LineCountW-1:0] count_q;
  logic     [GradSlots-1:0]                 err_q;
  logic     [GradSlots-1:0][       FpW-1:0] scale_q;
  logic     [GradSlots-1:0]                 freed_q;

  // Slot order: allocated, received, scaled, offered and reclaimed, each counted in load order
  logic     [ SlotPtrW-1:0]                 alloc_ptr_q;
  logic     [ SlotPtrW-1:0]                 recv_ptr_q;
  logic     [ SlotPtrW-1:0]                 scale_ptr_q;
  logic     [ SlotPtrW-1:0]                 ready_ptr_q;
  logic     [ SlotPtrW-1:0]                 reclaim_ptr_q;
  logic     [GradLineW-1:0]                 line_ptr_q;
  logic     [    UsedW-1:0]                 lines_used_q;

  // Take loads into a short queue, with their line count, page end and divisor
  logic     [     DimW-1:0]                 load_dim;
  waiting_t                                 load_entry;
  logic                                     waiting_valid;
  waiting_t                                 waiting;
  logic                                     load_fire;

  assign load_dim = job_table_i[JobIdxW'(load_i.job)].desc.dim;
  assign load_entry.job = load_i.job;
  assign load_entry.bag = load_i.bag;
  assign load_entry.addr = load_i.addr;
  assign load_entry.end_byte = {1'b0, load_i.addr[PageBits-1:0]} +
      (PageBits + 1)'({load_dim, 2'b00}) - 1'b1;
  assign load_entry.lines = LineCountW'((DimW'(load_dim) + DimW'(UpdLanes - 1)) >> $clog2(
      UpdLanes
  ));
  assign load_entry.divisor = (job_table_i[JobIdxW'(load_i.job)].desc.pool == PoolMean) ?
      load_i.count : LenW'(1);

  cur_fifo #(
      .data_t(waiting_t),
      .Depth (WaitDepth)
  ) u_waiting (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (load_valid_i),
      .in_ready_o (load_ready_o),
      .in_data_i  (load_entry),
      .out_valid_o(waiting_valid),
      .out_ready_i(load_fire),
      .out_data_o (waiting),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Allocate a slot and its lines when both are free
  logic                   slot_room;
  logic                   line_room;
  logic                   pend_room;
  logic  [LineCountW-1:0] load_lines;
  logic  [ GradSlotW-1:0] alloc_slot;
  pend_t                  pend_in;

  assign load_lines = waiting.lines;
  assign slot_room = (alloc_ptr_q - reclaim_ptr_q) != SlotPtrW'(GradSlots);
  assign line_room = (lines_used_q + UsedW'(load_lines)) <= UsedW'(GradLines);
  assign load_fire = waiting_valid && slot_room && line_room && pend_room;
  assign alloc_slot = alloc_ptr_q[GradSlotW-1:0];

  assign pend_in.slot = alloc_slot;
  assign pend_in.job = waiting.job;
  assign pend_in.bag = waiting.bag;
  assign pend_in.addr = waiting.addr;
  assign pend_in.end_byte = waiting.end_byte;

  // Queue the reads of accepted loads
  logic  pend_valid;
  logic  pend_pop;
  pend_t pend;

  cur_fifo #(
      .data_t(pend_t),
      .Depth (PendDepth)
  ) u_pend (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (load_fire),
      .in_ready_o (pend_room),
      .in_data_i  (pend_in),
      .out_valid_o(pend_valid),
      .out_ready_i(pend_pop),
      .out_data_o (pend),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Issue the gradient row as one read per 4 KB page
  logic                piece_q;
  logic                page_cross;
  logic [BeatBits-1:0] first_beat;
  logic [BeatBits-1:0] end_beat;
  logic [BeatBits-1:0] page_rest;
  logic [BeatBits-1:0] row_span;
  logic                rd_load;
  logic                rd_valid_q;
  rd_t                 rd_next;

  assign page_cross = pend.end_byte[PageBits];
  assign first_beat = pend.addr[PageBits-1:BeatBits];
  assign end_beat = pend.end_byte[PageBits-1:BeatBits];
  assign page_rest = ~first_beat;
  assign row_span = end_beat - first_beat;
  assign rd_load = pend_valid && (!rd_valid_q || rd_ready_i);
  assign pend_pop = rd_load && (!page_cross || piece_q);

  always_comb begin
    rd_next           = '0;
    rd_next.kind      = RdRow;
    rd_next.row_first = 1'b1;
    rd_next.row_last  = 1'b1;
    rd_next.slot      = UpdRdGrad;
    rd_next.win       = WinW'(pend.slot);
    rd_next.job       = pend.job;
    rd_next.bag       = pend.bag;
    rd_next.status    = StatusOk;
    rd_next.upd       = 1'b1;
    if (!piece_q) begin
      rd_next.addr   = {pend.addr[AddrW-1:BeatBits], {BeatBits{1'b0}}};
      rd_next.offset = pend.addr[BeatBits-1:0];
      if (page_cross) begin
        rd_next.len      = {2'b00, page_rest};
        rd_next.row_last = 1'b0;
      end else begin
        rd_next.len = {2'b00, row_span};
      end
    end else begin
      rd_next.addr      = {pend.addr[AddrW-1:PageBits] + 1'b1, {PageBits{1'b0}}};
      rd_next.len       = {2'b00, end_beat};
      rd_next.row_first = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      piece_q    <= 1'b0;
    end else begin
      if (rd_load) begin
        rd_valid_q <= 1'b1;
        piece_q    <= !pend_pop;
      end else if (rd_ready_i) begin
        rd_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_load) begin
      rd_o <= rd_next;
    end
  end

  assign rd_valid_o = rd_valid_q;

  // Compute the mean scale fl(1 / n), or 1 / 1 for other pooling
  logic            div_valid_q;
  logic [LenW-1:0] div_count_q;
  logic [ FpW-1:0] div_divisor;
  logic            div_out_valid;
  logic [ FpW-1:0] div_result;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_valid_q <= 1'b0;
      div_count_q <= '0;
    end else begin
      div_valid_q <= load_fire;
      if (load_fire) begin
        div_count_q <= waiting.divisor;
      end
    end
  end

  // Convert the count to binary32, which is exact up to 2^24
  logic [     4:0] div_lead;
  // The lowest bit is zero for every count up to 2^24
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LenW-2:0] div_fraction;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    div_lead = '0;
    for (int i = 0; i < LenW; i++) begin
      if (div_count_q[i]) div_lead = 5'(i);
    end
  end

  assign div_fraction = (LenW - 1)'(div_count_q << (5'(LenW - 1) - div_lead));
  assign div_divisor = (div_count_q == '0) ? '0 :
      {1'b0, 8'(div_lead) + 8'd127, div_fraction[LenW-2-:FpW-9]};

  cur_fp_div u_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (div_valid_q),
      .a_i        (One),
      .b_i        (div_divisor),
      .out_valid_o(div_out_valid),
      .y_o        (div_result)
  );

  // Realign the gradient beats into element lines
  logic                beat_err;
  logic [    DimW-1:0] beat_dim;
  logic                align_valid;
  logic                align_first;
  logic                align_last;
  logic [RowDataW-1:0] align_data;

  assign beat_ready_o = 1'b1;
  assign beat_err = beat_i.status == StatusReadError;
  assign beat_dim = job_table_i[JobIdxW'(beat_i.job)].desc.dim;

  cur_update_align #(
      .Reverse(1'b0)
  ) u_align (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_valid_i),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_first_i (beat_i.row_first),
      .in_last_i  (beat_i.row_last),
      .in_offset_i(beat_i.offset),
      .in_bytes_i (WrBytesW'({beat_dim, 2'b00})),
      .in_data_i  (beat_data_i),
      .out_valid_o(align_valid),
      .out_ready_i(1'b1),
      .out_first_o(align_first),
      .out_last_o (align_last),
      .out_data_o (align_data)
  );

  // Track the row being received
  logic [GradSlotW-1:0] row_slot_q;
  logic [GradLineW-1:0] row_base_q;
  logic [ RowLineW-1:0] row_line_q;
  logic                 row_err_q;
  logic                 row_start;
  logic [GradSlotW-1:0] beat_slot;

  assign beat_slot = beat_i.win[GradSlotW-1:0];
  assign row_start = beat_valid_i && beat_i.row_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_slot_q <= '0;
      row_base_q <= '0;
      row_line_q <= '0;
      row_err_q  <= 1'b0;
    end else begin
      if (align_valid) begin
        row_line_q <= row_line_q + 1'b1;
      end
      if (beat_valid_i && !beat_i.row_first && beat_err) begin
        row_err_q <= 1'b1;
      end
      if (row_start) begin
        row_slot_q <= beat_slot;
        row_base_q <= base_q[beat_slot];
        row_line_q <= '0;
        row_err_q  <= beat_err;
      end
    end
  end

  // Register the line write and the row's completion
  logic                 write_valid_q;
  logic [GradLineW-1:0] write_line_q;
  logic [LineDataW-1:0] write_data_q;
  logic                 done_valid_q;
  logic [GradSlotW-1:0] done_slot_q;
  logic                 done_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_line_q  <= '0;
      done_valid_q  <= 1'b0;
      done_slot_q   <= '0;
      done_err_q    <= 1'b0;
    end else begin
      write_valid_q <= align_valid;
      done_valid_q  <= align_valid && align_last;
      if (align_valid) begin
        write_line_q <= row_base_q + GradLineW'(row_line_q);
      end
      if (align_valid && align_last) begin
        done_slot_q <= row_slot_q;
        done_err_q  <= row_err_q || (beat_valid_i && !beat_i.row_first && beat_err);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (align_valid) begin
      write_data_q <= align_data;
    end
  end

  // Slot bookkeeping
  logic                 reclaim;
  logic [GradSlotW-1:0] reclaim_slot;
  logic [GradSlotW-1:0] ready_slot;
  logic                 ready_fire;

  assign ready_slot   = ready_ptr_q[GradSlotW-1:0];
  assign reclaim_slot = reclaim_ptr_q[GradSlotW-1:0];
  assign reclaim      = (reclaim_ptr_q != ready_ptr_q) && freed_q[reclaim_slot];
  assign ready_fire   = ready_valid_o && ready_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q   <= '0;
      recv_ptr_q    <= '0;
      scale_ptr_q   <= '0;
      ready_ptr_q   <= '0;
      reclaim_ptr_q <= '0;
      line_ptr_q    <= '0;
      lines_used_q  <= '0;
      freed_q       <= '0;
      err_q         <= '0;
      base_q        <= '0;
      count_q       <= '0;
    end else begin
      if (load_fire) begin
        alloc_ptr_q         <= alloc_ptr_q + 1'b1;
        line_ptr_q          <= line_ptr_q + GradLineW'(load_lines);
        base_q[alloc_slot]  <= line_ptr_q;
        count_q[alloc_slot] <= load_lines;
      end
      lines_used_q <= lines_used_q + (load_fire ? UsedW'(load_lines) : '0) -
          (reclaim ? UsedW'(count_q[reclaim_slot]) : '0);
      if (done_valid_q) begin
        recv_ptr_q <= recv_ptr_q + 1'b1;
        err_q[done_slot_q] <= done_err_q;
      end
      if (div_out_valid) begin
        scale_ptr_q <= scale_ptr_q + 1'b1;
      end
      if (ready_fire) begin
        ready_ptr_q <= ready_ptr_q + 1'b1;
      end
      if (reclaim) begin
        reclaim_ptr_q <= reclaim_ptr_q + 1'b1;
        freed_q[reclaim_slot] <= 1'b0;
      end
      if (free_valid_i) begin
        freed_q[free_slot_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (div_out_valid) begin
      scale_q[scale_ptr_q[GradSlotW-1:0]] <= div_result;
    end
  end

  // Offer loaded rows in load order
  assign ready_valid_o = (ready_ptr_q != recv_ptr_q) && (ready_ptr_q != scale_ptr_q);
  assign ready_o.slot  = ready_slot;
  assign ready_o.err   = err_q[ready_slot];
  assign ready_o.scale = scale_q[ready_slot];

  // Take line requests into one register per port
  logic   [Ports-1:0]                req_valid_q;
  logic   [Ports-1:0][GradLineW-1:0] req_line_q;
  logic   [Ports-1:0]                req_taken;
  logic   [Ports-1:0]                req_ready;
  logic   [Ports-1:0]                req_in_valid;
  gline_t [Ports-1:0]                req_in;

  assign req_in_valid     = {sum_line_valid_i, row_line_valid_i};
  assign req_in           = {sum_line_i, row_line_i};
  assign row_line_ready_o = req_ready[0];
  assign sum_line_ready_o = req_ready[1];

  for (genvar port = 0; port < Ports; port++) begin : g_request
    assign req_ready[port] = !req_valid_q[port] || req_taken[port];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_valid_q[port] <= 1'b0;
        req_line_q[port]  <= '0;
      end else if (req_ready[port]) begin
        req_valid_q[port] <= req_in_valid[port];
        if (req_in_valid[port]) begin
          req_line_q[port] <= base_q[req_in[port].slot] + GradLineW'(req_in[port].line);
        end
      end
    end
  end

  // Share the banks between the ports, alternating on a conflict
  logic             prefer_sum_q;
  logic             conflict;
  logic [Ports-1:0] req_bank;

  assign req_bank[0]  = req_line_q[0][0];
  assign req_bank[1]  = req_line_q[1][0];
  assign conflict     = (req_valid_q == '1) && (req_bank[0] == req_bank[1]);
  assign req_taken[0] = req_valid_q[0] && !(conflict && prefer_sum_q);
  assign req_taken[1] = req_valid_q[1] && !(conflict && !prefer_sum_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_sum_q <= 1'b0;
    end else if (conflict) begin
      prefer_sum_q <= !prefer_sum_q;
    end
  end

  // Line store: two banks by line parity, each with its own read and write port
  logic [Banks-1:0][LineDataW-1:0] bank_rdata;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic                 read;
    logic                 write;
    logic [BankAddrW-1:0] read_addr;

    assign read = (req_taken[0] && (req_bank[0] == 1'(bank))) ||
        (req_taken[1] && (req_bank[1] == 1'(bank)));
    assign read_addr = (req_taken[0] && (req_bank[0] == 1'(bank))) ?
        req_line_q[0][GradLineW-1:1] : req_line_q[1][GradLineW-1:1];
    assign write = write_valid_q && (write_line_q[0] == 1'(bank));

    cur_ram_1r1w #(
        .Words(BankWords),
        .Width(LineDataW)
    ) u_ram (
        .clk_i       (clk_i),
        .write_i     (write),
        .write_addr_i(write_line_q[GradLineW-1:1]),
        .wdata_i     (write_data_q),
        .read_i      (read),
        .read_addr_i (read_addr),
        .rdata_o     (bank_rdata[bank])
    );
  end

  // Return the lines two cycles after the bank read, in request order per port
  logic [Ports-1:0]                resp_valid_q;
  logic [Ports-1:0]                resp_bank_q;
  logic [Ports-1:0]                gline_valid_q;
  logic [Ports-1:0][LineDataW-1:0] gline_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q  <= '0;
      resp_bank_q   <= '0;
      gline_valid_q <= '0;
    end else begin
      resp_valid_q  <= req_taken;
      resp_bank_q   <= req_bank;
      gline_valid_q <= resp_valid_q;
    end
  end

  for (genvar port = 0; port < Ports; port++) begin : g_response
    always_ff @(posedge clk_i) begin
      if (resp_valid_q[port]) begin
        gline_data_q[port] <= bank_rdata[resp_bank_q[port]];
      end
    end
  end

  assign row_gline_valid_o = gline_valid_q[0];
  assign row_gline_data_o  = gline_data_q[0];
  assign sum_gline_valid_o = gline_valid_q[1];
  assign sum_gline_data_o  = gline_data_q[1];

`ifndef SYNTHESIS
  // Expected slot of each arriving row, for the checks below
  logic [ SlotPtrW-1:0] arrive_ptr_q;
  logic [GradSlotW-1:0] free_age;

  assign free_age = free_slot_i - reclaim_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_ptr_q <= '0;
    end else if (row_start) begin
      arrive_ptr_q <= arrive_ptr_q + 1'b1;
    end
  end

  a_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_o
  ));

  a_rd_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o |-> ({1'b0, rd_o.addr[PageBits-1:BeatBits]} + rd_o.len[BeatBits:0]) < 7'd64);

  a_ready_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_valid_o && !ready_ready_i |=> ready_valid_o && $stable(
      ready_o
  ));

  a_beat_of_loaded_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_start |-> (beat_slot == arrive_ptr_q[GradSlotW-1:0]) && (arrive_ptr_q != alloc_ptr_q));

  a_beat_slot_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_i && !beat_i.row_first |-> beat_slot == row_slot_q);

  a_line_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      align_valid |-> LineCountW'(row_line_q) < count_q[row_slot_q]);

  a_last_line_of_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      align_valid && align_last |-> LineCountW'(row_line_q) == count_q[row_slot_q] - 1'b1);

  a_first_line_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      align_valid && align_first |-> row_line_q == '0);

  a_free_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i |-> !freed_q[free_slot_i] &&
      (SlotPtrW'(free_age) < (ready_ptr_q - reclaim_ptr_q)));

  a_scale_before_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      div_out_valid |-> scale_ptr_q != alloc_ptr_q);

  a_lines_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lines_used_q <= UsedW'(GradLines));

  a_slots_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (alloc_ptr_q - reclaim_ptr_q) <= SlotPtrW'(GradSlots));

  a_one_bank_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_taken == '1 |-> req_bank[0] != req_bank[1]);
`endif

endmodule
