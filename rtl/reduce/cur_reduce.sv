// Chunk reducer

module cur_reduce #(
    parameter cur_pkg::cfg_t Cfg = cur_pkg::CfgDefault
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  cur_pkg::job_t       [    Cfg.jobs-1:0] job_table_i,
    input  logic                                   line_valid_i,
    output logic                                   line_ready_o,
    input  cur_pkg::line_t                         line_i,
    input  logic                [Cfg.lanes*32-1:0] line_data_i,
    output logic                                   drain_valid_o,
    input  logic                                   drain_ready_i,
    output cur_pkg::drain_t                        drain_o,
    output logic                [Cfg.lanes*32-1:0] drain_data_o,
    output logic                                   slot_free_valid_o,
    output cur_pkg::slot_free_t                    slot_free_o,
    output logic                                   line_done_o
);

  import cur_pkg::*;

  localparam int unsigned L = Cfg.lanes;
  localparam int unsigned LineBits = L * FpW;
  localparam int unsigned LanesW = $clog2(L);
  localparam int unsigned AccLines = Cfg.acc_words / L;
  localparam int unsigned AccAddrW = $clog2(AccLines);
  localparam int unsigned SlotLinesW = $clog2(SlotWords / L);
  localparam int unsigned Slots = Cfg.slots;
  localparam int unsigned JobIdxW = (Cfg.jobs > 1) ? $clog2(Cfg.jobs) : 1;
  localparam int unsigned LineCountW = LineW + 1;
  // Operand fetch plus the four adder stages
  localparam int unsigned Stages = 5;
  // Four drain lines ride out short stalls of the merge intake, which would otherwise stop this
  // reducer and, through the in-order reorder buffer, the other reducer of its port.
  localparam int unsigned DrainDepth = 4;
  localparam logic [FpW-1:0] AddIdentity = 32'h8000_0000;
  localparam logic [FpW-1:0] MaxIdentity = 32'hFF80_0000;

  typedef struct packed {
    logic                valid;
    logic                use_acc;
    logic                write;
    logic                drain;
    logic                max;
    logic [AccAddrW-1:0] addr;
    drain_t              info;
    slot_free_t          free;
  } meta_t;

  typedef struct packed {
    drain_t              info;
    slot_free_t          free;
    logic [LineBits-1:0] data;
  } drain_entry_t;

  // Job fields of the incoming line
  logic [      DimW-1:0] dim;
  logic                  is_max;
  logic [LineCountW-1:0] row_lines;
  logic [           1:0] log2_group;

  assign dim       = job_table_i[JobIdxW'(line_i.job)].desc.dim;
  assign is_max    = job_table_i[JobIdxW'(line_i.job)].desc.pool == PoolMax;
  assign row_lines = LineCountW'((dim + DimW'(L - 1)) >> LanesW);

  always_comb begin
    if (dim <= DimW'(128)) begin
      log2_group = 2'd0;
    end else if (dim <= DimW'(256)) begin
      log2_group = 2'd1;
    end else if (dim <= DimW'(512)) begin
      log2_group = 2'd2;
    end else begin
      log2_group = 2'd3;
    end
  end

  // Per-slot chunk state, kept at the group's base slot
  logic    [Slots-1:0]               loaded_q;
  logic    [Slots-1:0]               zeroed_q;
  logic    [Slots-1:0][InChunkW-1:0] count_q;
  status_e [Slots-1:0]               status_q;
  logic    [Slots-1:0][InChunkW-1:0] error_pos_q;
  logic                              stream_row_q;
  logic                              expand_q;
  logic    [LineW-1:0]               drain_line_q;

  logic    [SlotW-1:0]               slot;
  logic                              is_row;
  logic                              chunk_end;
  logic                              row_stream;
  logic                              slot_loaded;
  logic                              need_expand;
  logic                              empty_end;
  logic                              consume_only;

  assign slot         = line_i.slot;
  assign is_row       = (line_i.kind == RdRow) || (line_i.kind == RdZero);
  assign chunk_end    = line_i.row_last && line_i.chunk_last;
  assign row_stream   = (line_i.line == '0) ? line_i.chunk_last : stream_row_q;
  assign slot_loaded  = loaded_q[slot];
  assign consume_only = !is_row && !chunk_end;
  assign empty_end    = !is_row && chunk_end && !slot_loaded;
  // Read a last row back out after its own write when chunk_last reached only its later lines,
  // because its first lines were already written back.
  assign need_expand  = chunk_end && (is_row ? !row_stream : slot_loaded);

  // Drain fields of the last line
  drain_t     info_base;
  drain_t     info;
  slot_free_t free;
  logic       slot_has_error;

  assign slot_has_error = status_q[slot] != StatusOk;

  always_comb begin
    info_base           = '0;
    info_base.win       = line_i.win;
    info_base.zeroed    = zeroed_q[slot] || (line_i.kind == RdZero);
    info_base.count     = count_q[slot] + InChunkW'(is_row);
    info_base.status    = slot_has_error ? status_q[slot] : line_i.status;
    info_base.error_pos = slot_has_error ? error_pos_q[slot] : line_i.pos;
    free.slot           = slot;
    free.log2_group     = log2_group;
  end

  // Select what to issue
  logic                issue;
  logic                issue_use_acc;
  logic                issue_write;
  logic                issue_drain;
  logic                issue_identity;
  logic                accept_on_issue;
  logic                expand_start;
  logic [AccAddrW-1:0] issue_addr;
  logic [AccAddrW-1:0] slot_base;
  logic                en;
  logic                hazard;
  logic                can_issue;
  logic                fire;
  logic                accept;

  assign slot_base = AccAddrW'(slot) << SlotLinesW;

  always_comb begin
    issue           = 1'b0;
    issue_use_acc   = 1'b0;
    issue_write     = 1'b0;
    issue_drain     = 1'b0;
    issue_identity  = 1'b0;
    accept_on_issue = 1'b0;
    expand_start    = 1'b0;
    issue_addr      = slot_base + AccAddrW'(line_i.line);
    info            = info_base;
    info.line       = line_i.line;
    info.last       = 1'b0;
    info.empty      = 1'b0;
    if (line_valid_i && !consume_only) begin
      if (empty_end) begin
        issue           = 1'b1;
        issue_drain     = 1'b1;
        accept_on_issue = 1'b1;
        info.line       = '0;
        info.last       = 1'b1;
        info.empty      = 1'b1;
      end else if (need_expand && expand_q) begin
        issue           = 1'b1;
        issue_use_acc   = 1'b1;
        issue_drain     = 1'b1;
        issue_identity  = 1'b1;
        issue_addr      = slot_base + AccAddrW'(drain_line_q);
        info.line       = drain_line_q;
        info.last       = LineCountW'(drain_line_q) == row_lines - 1'b1;
        accept_on_issue = info.last;
      end else if (need_expand) begin
        issue         = is_row;
        issue_use_acc = slot_loaded;
        issue_write   = 1'b1;
        expand_start  = 1'b1;
      end else begin
        issue           = 1'b1;
        issue_use_acc   = slot_loaded;
        issue_write     = !row_stream;
        issue_drain     = row_stream;
        info.last       = chunk_end;
        accept_on_issue = 1'b1;
      end
    end
  end

  // Hold a line whose accumulator line is still in the adder pipeline
  meta_t [Stages-1:0] meta_q;

  always_comb begin
    hazard = 1'b0;
    for (int i = 0; i < Stages; i++) begin
      if (meta_q[i].valid && meta_q[i].write && (meta_q[i].addr == issue_addr)) begin
        hazard = 1'b1;
      end
    end
  end

  assign can_issue    = en && !(issue_use_acc && hazard);
  assign fire         = issue && can_issue;
  assign line_ready_o = consume_only || (accept_on_issue && can_issue);
  assign accept       = line_valid_i && line_ready_o;

  // Slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q     <= '0;
      zeroed_q     <= '0;
      count_q      <= '0;
      status_q     <= {Slots{StatusOk}};
      error_pos_q  <= '0;
      stream_row_q <= 1'b0;
    end else if (accept) begin
      if (!slot_has_error && (line_i.status != StatusOk)) begin
        status_q[slot]    <= line_i.status;
        error_pos_q[slot] <= line_i.pos;
      end
      if (is_row && (line_i.line == '0)) begin
        stream_row_q <= line_i.chunk_last;
      end
      if (is_row && line_i.row_last) begin
        loaded_q[slot] <= 1'b1;
        count_q[slot]  <= count_q[slot] + 1'b1;
        zeroed_q[slot] <= zeroed_q[slot] || (line_i.kind == RdZero);
      end
      if (chunk_end) begin
        loaded_q[slot]    <= 1'b0;
        zeroed_q[slot]    <= 1'b0;
        count_q[slot]     <= '0;
        status_q[slot]    <= StatusOk;
        error_pos_q[slot] <= '0;
      end
    end
  end

  // Step through a chunk-end read-out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expand_q     <= 1'b0;
      drain_line_q <= '0;
    end else if (expand_start && (fire || !issue)) begin
      expand_q     <= 1'b1;
      drain_line_q <= '0;
    end else if (expand_q && fire) begin
      if (accept_on_issue) begin
        expand_q     <= 1'b0;
        drain_line_q <= '0;
      end else begin
        drain_line_q <= drain_line_q + 1'b1;
      end
    end
  end

  // Operand registers and pipeline tags
  meta_t                issue_meta;
  logic  [LineBits-1:0] operand_b_q;
  logic  [LineBits-1:0] identity;
  logic  [LineBits-1:0] issue_b;
  logic  [LineBits-1:0] operand_a;
  logic  [LineBits-1:0] acc_rdata;
  logic  [LineBits-1:0] result;

  always_comb begin
    issue_meta         = '0;
    issue_meta.valid   = fire;
    issue_meta.use_acc = issue_use_acc;
    issue_meta.write   = issue_write;
    issue_meta.drain   = issue_drain;
    issue_meta.max     = is_max;
    issue_meta.addr    = issue_addr;
    issue_meta.info    = info;
    issue_meta.free    = free;
  end

  assign identity = {L{is_max ? MaxIdentity : AddIdentity}};

  always_comb begin
    if (issue_identity) begin
      issue_b = identity;
    end else if (line_i.kind == RdZero) begin
      issue_b = '0;
    end else begin
      issue_b = line_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= '0;
    end else if (en) begin
      meta_q <= {meta_q[Stages-2:0], issue_meta};
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      operand_b_q <= issue_b;
    end
  end

  // Accumulator
  cur_ram_1r1w #(
      .Words(AccLines),
      .Width(LineBits)
  ) u_acc (
      .clk_i       (clk_i),
      .write_i     (en && meta_q[Stages-1].valid && meta_q[Stages-1].write),
      .write_addr_i(meta_q[Stages-1].addr),
      .wdata_i     (result),
      .read_i      (fire && issue_use_acc),
      .read_addr_i (issue_addr),
      .rdata_o     (acc_rdata)
  );

  // Add or take the maximum
  // A first row meets the identity (-0 or -inf) instead of the accumulator, so loading costs no
  // extra path.
  assign operand_a = meta_q[0].use_acc ? acc_rdata : {L{meta_q[0].max ? MaxIdentity : AddIdentity}};

  cur_fp_lanes #(
      .Lanes(L)
  ) u_lanes (
      .clk_i(clk_i),
      .en_i (en),
      .max_i(meta_q[0].max),
      .a_i  (operand_a),
      .b_i  (operand_b_q),
      .y_o  (result)
  );

  // Drain buffer
  // The whole pipeline holds while the buffer is full, so the enable comes from a register.
  localparam int unsigned DrainCountW = $clog2(DrainDepth + 1);

  drain_entry_t                   push_entry;
  drain_entry_t                   pop_entry;
  logic                           push;
  logic                           push_ready;
  logic                           pop;
  logic         [DrainCountW-1:0] drain_count;

  assign push            = en && meta_q[Stages-1].valid && meta_q[Stages-1].drain;
  assign push_entry.info = meta_q[Stages-1].info;
  assign push_entry.free = meta_q[Stages-1].free;
  assign push_entry.data = meta_q[Stages-1].info.empty ? '0 : result;
  assign en              = drain_count != DrainCountW'(DrainDepth);

  // Keep the buffer in flops although it passes 4,096 bits at 32 lanes, because merge takes its
  // head in the same cycle and four words would waste most of the smallest macro
  cur_fifo #(
      .data_t(drain_entry_t),
      .Depth (DrainDepth)
  ) u_drain_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (push_entry),
      .out_valid_o(drain_valid_o),
      .out_ready_i(drain_ready_i),
      .out_data_o (pop_entry),
      .count_o    (drain_count)
  );

  assign drain_o      = pop_entry.info;
  assign drain_data_o = pop_entry.data;
  assign pop          = drain_valid_o && drain_ready_i;

  // Return slots and count work
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_valid_o <= 1'b0;
      slot_free_o       <= '0;
      line_done_o       <= 1'b0;
    end else begin
      slot_free_valid_o <= pop && pop_entry.info.last;
      slot_free_o       <= pop_entry.free;
      line_done_o       <= accept && is_row;
    end
  end

`ifndef SYNTHESIS
  a_line_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_valid_i && !line_ready_o |=> line_valid_i && $stable(
      line_i
  ) && $stable(
      line_data_i
  ));

  a_drain_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_valid_o && !drain_ready_i |=> drain_valid_o && $stable(
      drain_o
  ) && $stable(
      drain_data_o
  ));

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> push_ready);

  a_expand_holds_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expand_q |-> line_valid_i);

  a_line_in_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_valid_i && is_row |-> LineCountW'(line_i.line) < row_lines);

  a_group_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_valid_i |-> (line_i.slot & ((SlotW'(1) << log2_group) - 1'b1)) == '0);

  for (genvar lane = 0; lane < L; lane++) begin : g_canonical
    a_drain_nan_canonical :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drain_valid_o && !drain_o.empty && (drain_data_o[lane*32+23+:8] == 8'hFF) &&
        (drain_data_o[lane*32+:23] != '0) |-> drain_data_o[lane*32+:32] == 32'h7FC0_0000);
  end

  a_no_read_of_pending_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire && issue_use_acc |-> !hazard);

  // Window index of the chunk loaded in each slot
  logic [Slots-1:0][WinW-1:0] loaded_win_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_win_q <= '0;
    end else if (accept && is_row && line_i.row_last && !slot_loaded) begin
      loaded_win_q[slot] <= line_i.win;
    end
  end

  // Two chunks can share a slot group, so a line of the later chunk must not reach a slot that
  // still accumulates the earlier one.
  a_slot_one_chunk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_valid_i && slot_loaded |-> line_i.win == loaded_win_q[slot]);
`endif

endmodule
