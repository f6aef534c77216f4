// Write bursts, strobes and responses

module cur_out_axi_write #(
    parameter cur_pkg::cfg_t Cfg      = cur_pkg::CfgTraining,
    parameter type           wr_req_t = cur_pkg::wr_axi_req_t,
    parameter type           wr_rsp_t = cur_pkg::wr_axi_rsp_t
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic            [       Cfg.jobs-1:0] failed_i,
    input  logic                                  fwd_cmd_valid_i,
    output logic                                  fwd_cmd_ready_o,
    input  cur_pkg::wcmd_t                        fwd_cmd_i,
    input  logic            [  cur_pkg::JobW-1:0] fwd_job_i,
    input  logic            [  cur_pkg::BagW-1:0] fwd_bag_i,
    input  logic                                  fwd_data_valid_i,
    output logic                                  fwd_data_ready_o,
    input  cur_pkg::wdata_t                       fwd_data_i,
    input  logic                                  upd_cmd_valid_i,
    output logic                                  upd_cmd_ready_o,
    input  cur_pkg::wcmd_t                        upd_cmd_i,
    input  logic                                  upd_data_valid_i,
    output logic                                  upd_data_ready_o,
    input  cur_pkg::wdata_t                       upd_data_i,
    output wr_req_t                               wr_axi_req_o,
    input  wr_rsp_t                               wr_axi_rsp_i,
    output logic                                  drop_valid_o,
    output logic            [  cur_pkg::JobW-1:0] drop_job_o,
    output logic                                  cpl_valid_o,
    output logic                                  cpl_upd_o,
    output logic            [  cur_pkg::JobW-1:0] cpl_job_o,
    output logic            [  cur_pkg::BagW-1:0] cpl_bag_o,
    output logic            [cur_pkg::WrTagW-1:0] cpl_tag_o,
    output logic                                  cpl_err_o,
    output logic            [      Cfg.ports-1:0] snoop_valid_o,
    // A build without the cache has nothing to acknowledge
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [      Cfg.ports-1:0] snoop_ready_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output cur_pkg::snoop_t                       snoop_o
);

  import cur_pkg::*;

  localparam int unsigned BeatBytes = RowDataW / 8;
  localparam int unsigned ByteW = $clog2(BeatBytes);
  localparam int unsigned IdSlots = 128;
  localparam int unsigned IdSlotW = $clog2(IdSlots);
  localparam int unsigned PageLineW = 6;
  localparam int unsigned AwDepth = 4;
  localparam int unsigned InfoDepth = 8;
  localparam int unsigned LeadW = IdSlotW + 2;
  localparam int unsigned JobIdxW = $clog2(Cfg.jobs);
  localparam logic [2:0] AxiSize64 = 3'd6;
  localparam logic [3:0] AxiCacheNormal = 4'b0011;

  // Command of one slot, read back when its last response arrives
  typedef struct packed {
    logic              upd;
    logic [JobW-1:0]   job;
    logic [BagW-1:0]   bag;
    logic [WrTagW-1:0] tag;
  } payload_t;

  // Beat layout of one command for the W channel
  typedef struct packed {
    logic                 upd;
    logic                 drop;
    logic [PageLineW-1:0] first_last;  // last beat of the first burst
    logic [PageLineW:0]   last;        // last beat of the command
    logic [ByteW-1:0]     offset;
    logic [ByteW-1:0]     tail;        // last byte of the command in its beat
  } info_t;

  localparam int unsigned PayloadW = $bits(payload_t);

  // Pick whole commands in turn
  logic  [         1:0] request;
  logic  [         1:0] grant;
  logic                 pick_upd;
  logic                 cmd_take;
  wcmd_t                picked;
  logic  [WrBytesW-1:0] span;
  logic  [ PageLineW:0] end_line;

  assign request = {upd_cmd_valid_i, fwd_cmd_valid_i};

  cur_rr_arb #(
      .N(2)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (request),
      .advance_i(cmd_take),
      .grant_o  (grant),
      /* verilator lint_off PINCONNECTEMPTY */
      .index_o  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign pick_upd = grant[1];
  assign picked = pick_upd ? upd_cmd_i : fwd_cmd_i;
  assign span = WrBytesW'(picked.addr[ByteW-1:0]) + picked.bytes - 1'b1;
  assign end_line = {1'b0, picked.addr[11:ByteW]} + span[WrBytesW-1:ByteW];
  assign fwd_cmd_ready_o = cmd_take && grant[0];
  assign upd_cmd_ready_o = cmd_take && grant[1];

  // Register the command with its burst split
  logic                 c_valid_q;
  logic                 c_upd_q;
  logic [    AddrW-1:0] c_addr_q;
  logic [     JobW-1:0] c_job_q;
  logic [     BagW-1:0] c_bag_q;
  logic [   WrTagW-1:0] c_tag_q;
  logic                 c_cross_q;
  logic [PageLineW-1:0] c_first_last_q;
  logic [  PageLineW:0] c_last_q;
  logic [PageLineW-1:0] c_second_last_q;
  logic [    ByteW-1:0] c_tail_q;
  logic                 c_second_q;
  logic [   AddrW-13:0] next_page_q;
  logic [  IdSlotW-1:0] c_slot_q;
  logic                 c_done;

  assign cmd_take = (!c_valid_q || c_done) && (request != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else if (!c_valid_q || c_done) begin
      c_valid_q <= request != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_take) begin
      c_upd_q         <= pick_upd;
      c_addr_q        <= picked.addr;
      c_job_q         <= fwd_job_i;
      c_bag_q         <= fwd_bag_i;
      c_tag_q         <= picked.tag;
      c_cross_q       <= end_line[PageLineW];
      c_last_q        <= span[WrBytesW-1:ByteW];
      c_first_last_q  <= end_line[PageLineW] ? ~picked.addr[11:ByteW] : span[11:ByteW];
      c_second_last_q <= end_line[PageLineW-1:0];
      c_tail_q        <= span[ByteW-1:0];
    end
  end

  // Issue the bursts of the command, the second one a cycle later
  logic                 drop;
  logic                 slot_avail;
  logic   [IdSlotW-1:0] free_slot;
  logic                 alloc;
  logic                 aw_in_ready;
  logic                 aw_push;
  wr_aw_t               aw_in;
  logic                 info_in_ready;
  logic                 info_push;
  info_t                info_in;
  logic                 free_push;
  logic   [IdSlotW-1:0] free_push_slot;

  assign drop = !c_upd_q && failed_i[JobIdxW'(c_job_q)];
  assign info_in = '{
          upd: c_upd_q,
          drop: drop,
          first_last: c_first_last_q,
          last: c_last_q,
          offset: c_addr_q[ByteW-1:0],
          tail: c_tail_q
      };

  always_comb begin
    info_push = 1'b0;
    aw_push   = 1'b0;
    alloc     = 1'b0;
    c_done    = 1'b0;
    if (c_valid_q) begin
      if (c_second_q) begin
        aw_push = aw_in_ready;
        c_done  = aw_in_ready;
      end else if (drop) begin
        info_push = info_in_ready;
        c_done    = info_in_ready;
      end else if (info_in_ready && aw_in_ready && slot_avail) begin
        info_push = 1'b1;
        aw_push   = 1'b1;
        alloc     = 1'b1;
        c_done    = !c_cross_q;
      end
    end
  end

  always_comb begin
    aw_in       = '0;
    aw_in.size  = AxiSize64;
    aw_in.burst = AxiBurstIncr;
    aw_in.cache = AxiCacheNormal;
    if (c_second_q) begin
      aw_in.id   = {c_slot_q, 1'b1};
      aw_in.addr = {next_page_q, 12'h000};
      aw_in.len  = 8'(c_second_last_q);
    end else begin
      aw_in.id   = {free_slot, 1'b0};
      aw_in.addr = {c_addr_q[AddrW-1:ByteW], ByteW'(0)};
      aw_in.len  = 8'(c_first_last_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_second_q <= 1'b0;
    end else if (alloc && c_cross_q) begin
      c_second_q <= 1'b1;
    end else if (c_done) begin
      c_second_q <= 1'b0;
    end
  end

  // Step to the next page while the first burst issues, off the path of the second
  always_ff @(posedge clk_i) begin
    if (alloc) begin
      c_slot_q    <= free_slot;
      next_page_q <= c_addr_q[AddrW-1:12] + 1'b1;
    end
  end

  assign drop_valid_o = c_valid_q && !c_second_q && drop && info_in_ready;
  assign drop_job_o   = c_job_q;

  cur_idx_freelist #(
      .Blocks(IdSlots)
  ) u_slots (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .avail_o     (slot_avail),
      .pop_i       (alloc),
      .block_o     (free_slot),
      .push_i      ({1'b0, free_push}),
      .push_block_i({IdSlotW'(0), free_push_slot}),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // AW channel
  logic   aw_valid;
  wr_aw_t aw_out;

  cur_fifo #(
      .data_t(wr_aw_t),
      .Depth (AwDepth)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_push),
      .in_ready_o (aw_in_ready),
      .in_data_i  (aw_in),
      .out_valid_o(aw_valid),
      .out_ready_i(wr_axi_rsp_i.aw_ready),
      .out_data_o (aw_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // W channel: beats of the commands in order, strobes from the byte range, none on a poisoned beat
  logic                   info_valid;
  logic                   info_pop;
  info_t                  info;
  logic   [  PageLineW:0] beat_q;
  logic                   data_valid;
  wdata_t                 data;
  logic                   burst_start;
  logic                   last_beat;
  logic                   burst_last;
  logic                   w_valid_q;
  logic   [ RowDataW-1:0] w_data_q;
  logic   [BeatBytes-1:0] w_strb_q;
  logic                   w_last_q;
  logic                   w_free;
  logic                   beat_take;
  logic                   aw_done;
  logic   [    LeadW-1:0] aw_lead_q;
  logic   [BeatBytes-1:0] low_strb;
  logic   [BeatBytes-1:0] high_strb;

  cur_fifo #(
      .data_t(info_t),
      .Depth (InfoDepth)
  ) u_info_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (info_push),
      .in_ready_o (info_in_ready),
      .in_data_i  (info_in),
      .out_valid_o(info_valid),
      .out_ready_i(info_pop),
      .out_data_o (info),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign data_valid = info.upd ? upd_data_valid_i : fwd_data_valid_i;
  assign data = info.upd ? upd_data_i : fwd_data_i;
  assign burst_start = (beat_q == '0) || (beat_q == {1'b0, info.first_last} + 1'b1);
  assign last_beat = (beat_q == info.last);
  assign burst_last = last_beat || (beat_q == {1'b0, info.first_last});
  assign w_free = !w_valid_q || wr_axi_rsp_i.w_ready;
  assign beat_take = info_valid && data_valid &&
      (info.drop || (w_free && (!burst_start || aw_lead_q != '0)));
  assign info_pop = beat_take && last_beat;
  assign fwd_data_ready_o = beat_take && !info.upd;
  assign upd_data_ready_o = beat_take && info.upd;
  assign aw_done = aw_valid && wr_axi_rsp_i.aw_ready;

  assign low_strb = (beat_q == '0) ? ~((BeatBytes'(1) << info.offset) - 1'b1) : '1;
  assign high_strb = last_beat ? {BeatBytes{1'b1}} >> (ByteW'(BeatBytes - 1) - info.tail) : '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q    <= '0;
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
      aw_lead_q <= '0;
    end else begin
      if (beat_take) begin
        beat_q <= last_beat ? '0 : beat_q + 1'b1;
      end
      if (beat_take && !info.drop) begin
        w_valid_q <= 1'b1;
        w_last_q  <= burst_last;
      end else if (wr_axi_rsp_i.w_ready) begin
        w_valid_q <= 1'b0;
      end
      aw_lead_q <= aw_lead_q + LeadW'(aw_done) - LeadW'(beat_take && !info.drop && burst_start);
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take && !info.drop) begin
      w_data_q <= data.data;
      w_strb_q <= data.poison ? '0 : low_strb & high_strb;
    end
  end

  // Responses passed on to the slots, after the caches have snooped their bursts
  logic               b_ready;
  logic               resp_valid;
  logic [IdSlotW-1:0] resp_slot;
  logic               resp_err;

  if (Cfg.cache_lines == 0) begin : g_no_snoop
    assign b_ready       = rst_ni;
    assign resp_valid    = wr_axi_rsp_i.b_valid;
    assign resp_slot     = wr_axi_rsp_i.b.id[WrIdW-1:1];
    assign resp_err      = wr_axi_rsp_i.b.resp inside {AxiRespSlverr, AxiRespDecerr};
    assign snoop_valid_o = '0;
    assign snoop_o       = '0;
  end else begin : g_snoop
    localparam int unsigned Ports = Cfg.ports;
    localparam int unsigned BurstLenW = PageLineW;

    typedef struct packed {
      logic [AddrW-1:6]     line;
      logic [BurstLenW-1:0] len;
    } burst_t;

    // Record each burst's lines by its ID as the AW is queued
    logic   b_take;
    burst_t burst_in;
    burst_t burst_out;

    assign b_take   = wr_axi_rsp_i.b_valid && b_ready;
    assign burst_in = '{line: aw_in.addr[AddrW-1:6], len: aw_in.len[BurstLenW-1:0]};

    cur_ram_1r1w #(
        .Words(2 * IdSlots),
        .Width($bits(burst_t))
    ) u_bursts (
        .clk_i       (clk_i),
        .write_i     (aw_push),
        .write_addr_i(aw_in.id),
        .wdata_i     (burst_in),
        .read_i      (b_take),
        .read_addr_i (wr_axi_rsp_i.b.id),
        .rdata_o     (burst_out)
    );

    // Hold one response while its burst is read back. The RAM keeps its read data until the
    // next read, which waits for this stage to empty.
    logic               held_valid_q;
    logic [IdSlotW-1:0] held_slot_q;
    logic               held_err_q;
    logic               held_move;

    assign b_ready = rst_ni && !held_valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_valid_q <= 1'b0;
      end else if (b_take) begin
        held_valid_q <= 1'b1;
      end else if (held_move) begin
        held_valid_q <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (b_take) begin
        held_slot_q <= wr_axi_rsp_i.b.id[WrIdW-1:1];
        held_err_q  <= wr_axi_rsp_i.b.resp inside {AxiRespSlverr, AxiRespDecerr};
      end
    end

    // Present the burst to every cache and note each acknowledge
    logic                 snoop_valid_q;
    snoop_t               snoop_q;
    logic   [IdSlotW-1:0] snoop_slot_q;
    logic                 snoop_err_q;
    logic   [  Ports-1:0] acked_q;
    logic                 snoop_done;

    assign snoop_done = snoop_valid_q && ((acked_q | snoop_ready_i) == '1);
    assign held_move  = held_valid_q && (!snoop_valid_q || snoop_done);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        snoop_valid_q <= 1'b0;
        acked_q       <= '0;
      end else begin
        if (held_move) begin
          snoop_valid_q <= 1'b1;
        end else if (snoop_done) begin
          snoop_valid_q <= 1'b0;
        end
        if (held_move || snoop_done) begin
          acked_q <= '0;
        end else begin
          acked_q <= acked_q | (snoop_valid_o & snoop_ready_i);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (held_move) begin
        snoop_q      <= '{line: burst_out.line, len: 8'(burst_out.len)};
        snoop_slot_q <= held_slot_q;
        snoop_err_q  <= held_err_q;
      end
    end

    assign snoop_valid_o = {Ports{snoop_valid_q}} & ~acked_q;
    assign snoop_o       = snoop_q;

    // Pass the response on in the cycle the last cache acknowledges
    assign resp_valid    = snoop_done;
    assign resp_slot     = snoop_slot_q;
    assign resp_err      = snoop_err_q;

`ifndef SYNTHESIS
    // Count acknowledges at each port and responses passed on
    logic [     15:0]       resp_count_q;
    logic [Ports-1:0][15:0] ack_count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        resp_count_q <= '0;
        ack_count_q  <= '0;
      end else begin
        resp_count_q <= resp_count_q + 16'(resp_valid);
        for (int p = 0; p < Ports; p++) begin
          ack_count_q[p] <= ack_count_q[p] + 16'(snoop_valid_o[p] && snoop_ready_i[p]);
        end
      end
    end

    // Check the join: a response goes on only once every cache has acknowledged its burst, and
    // no cache acknowledges a burst twice
    for (genvar p = 0; p < Ports; p++) begin : g_port_checks
      logic [15:0] acks;

      assign acks = ack_count_q[p] + 16'(snoop_valid_o[p] && snoop_ready_i[p]);

      a_resp_after_ack :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          resp_valid |-> acks == resp_count_q + 1'b1);
      a_ack_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          acks - resp_count_q inside {16'd0, 16'd1});
      a_snoop_stable :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          snoop_valid_o[p] && !snoop_ready_i[p] |=> snoop_valid_o[p] && $stable(
          snoop_o
      ));
    end

    a_snoop_burst :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        snoop_valid_q |-> snoop_q.len <= 8'd63 && snoop_q.line[11:6] + snoop_q.len[5:0]
        >= snoop_q.line[11:6]);
`endif
  end

  // BREADY is high outside reset unless a response waits for the snoop
  always_comb begin
    wr_axi_req_o          = '0;
    wr_axi_req_o.aw       = aw_out;
    wr_axi_req_o.aw_valid = aw_valid;
    wr_axi_req_o.w.data   = w_data_q;
    wr_axi_req_o.w.strb   = w_strb_q;
    wr_axi_req_o.w.last   = w_last_q;
    wr_axi_req_o.w_valid  = w_valid_q;
    wr_axi_req_o.b_ready  = b_ready;
  end

  // Count the responses of each slot, and free it after the last one
  logic     [IdSlots-1:0][1:0] pending_q;
  logic     [IdSlots-1:0]      err_q;
  logic                        b_valid_q;
  logic     [IdSlotW-1:0]      b_slot_q;
  logic                        b_err_q;
  logic     [IdSlotW-1:0]      b_slot;
  logic                        b_final;
  logic                        cpl_valid_q;
  logic                        cpl_err_q;
  payload_t                    payload_in;
  payload_t                    payload_out;

  assign b_slot = b_slot_q;
  assign b_final = b_valid_q && (pending_q[b_slot] == 2'd1);
  assign free_push = b_final;
  assign free_push_slot = b_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q   <= 1'b0;
      pending_q   <= '0;
      err_q       <= '0;
      cpl_valid_q <= 1'b0;
    end else begin
      b_valid_q   <= resp_valid;
      cpl_valid_q <= b_final;
      if (b_valid_q) begin
        pending_q[b_slot] <= pending_q[b_slot] - 1'b1;
        err_q[b_slot]     <= err_q[b_slot] || b_err_q;
      end
      if (alloc) begin
        pending_q[free_slot] <= c_cross_q ? 2'd2 : 2'd1;
        err_q[free_slot]     <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (resp_valid) begin
      b_slot_q <= resp_slot;
      b_err_q  <= resp_err;
    end
    if (b_final) begin
      cpl_err_q <= err_q[b_slot] || b_err_q;
    end
  end

  assign payload_in = '{upd: c_upd_q, job: c_job_q, bag: c_bag_q, tag: c_tag_q};

  cur_ram_1r1w #(
      .Words(IdSlots),
      .Width(PayloadW)
  ) u_payload (
      .clk_i       (clk_i),
      .write_i     (alloc),
      .write_addr_i(free_slot),
      .wdata_i     (payload_in),
      .read_i      (b_final),
      .read_addr_i (b_slot),
      .rdata_o     (payload_out)
  );

  // Register the completion, because the payload comes from a RAM macro late in the cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_o <= 1'b0;
    end else begin
      cpl_valid_o <= cpl_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_valid_q) begin
      cpl_upd_o <= payload_out.upd;
      cpl_job_o <= payload_out.job;
      cpl_bag_o <= payload_out.bag;
      cpl_tag_o <= payload_out.tag;
      cpl_err_o <= cpl_err_q;
    end
  end

`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_axi_req_o.aw_valid && !wr_axi_rsp_i.aw_ready |=> wr_axi_req_o.aw_valid && $stable(
      wr_axi_req_o.aw
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_axi_req_o.w_valid && !wr_axi_rsp_i.w_ready |=> wr_axi_req_o.w_valid && $stable(
      wr_axi_req_o.w
  ));
  a_fwd_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fwd_cmd_valid_i && !fwd_cmd_ready_o |=> fwd_cmd_valid_i && $stable(
      fwd_cmd_i
  ) && $stable(
      fwd_job_i
  ) && $stable(
      fwd_bag_i
  ));
  a_upd_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      upd_cmd_valid_i && !upd_cmd_ready_o |=> upd_cmd_valid_i && $stable(
      upd_cmd_i
  ));
  a_cmd_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_take |-> picked.bytes != '0 && picked.bytes <= WrBytesW'(4096));
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));
  a_data_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_take |-> data.last == last_beat);
  a_strobe_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_take && !info.drop && !data.poison |-> (low_strb & high_strb) != '0);
  a_poison_unstrobed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_take && !info.drop && data.poison |=> w_strb_q == '0);
  a_fwd_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_data_valid_i |-> !fwd_data_i.poison);
  a_burst_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_push |-> aw_in.len <= 8'd63 && aw_in.addr[11:6] + aw_in.len[5:0] >= aw_in.addr[11:6]);
  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_take && !info.drop && burst_start |-> aw_lead_q != '0);
  a_slot_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> pending_q[free_slot] == '0);
  a_b_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_q |-> pending_q[b_slot] != '0);
  a_drop_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_valid_o |-> !c_upd_q);
  a_no_slot_clash :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc && b_valid_q |-> free_slot != b_slot);
`endif

endmodule
