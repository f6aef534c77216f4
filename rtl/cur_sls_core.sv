// Curassow-SLS shared core

module cur_sls_core #(
    parameter cur_pkg::cfg_t Cfg       = cur_pkg::CfgDefault,
    parameter type           apb_req_t = cur_pkg::apb_req_t,
    parameter type           apb_rsp_t = cur_pkg::apb_rsp_t,
    parameter type           idx_req_t = cur_pkg::idx_axi_req_t,
    parameter type           idx_rsp_t = cur_pkg::idx_axi_rsp_t,
    parameter type           row_req_t = cur_pkg::row_axi_req_t,
    parameter type           row_rsp_t = cur_pkg::row_axi_rsp_t
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  apb_req_t                                apb_req_i,
    output apb_rsp_t                                apb_rsp_o,
    output idx_req_t                                idx_axi_req_o,
    input  idx_rsp_t                                idx_axi_rsp_i,
    output row_req_t        [        Cfg.ports-1:0] row_axi_req_o,
    input  row_rsp_t        [        Cfg.ports-1:0] row_axi_rsp_i,
    output logic            [   cur_pkg::Rings-1:0] irq_o,
    output cur_pkg::job_t   [         Cfg.jobs-1:0] job_table_o,
    output logic            [         Cfg.jobs-1:0] abort_o,
    output logic                                    obeat_valid_o,
    input  logic                                    obeat_ready_i,
    output cur_pkg::obeat_t                         obeat_o,
    output logic            [cur_pkg::RowDataW-1:0] obeat_data_o,
    input  logic                                    done_valid_i,
    output logic                                    done_ready_o,
    input  cur_pkg::done_t                          done_i,
    // The inference variant reads none of the training inputs
    /* verilator lint_off UNUSEDSIGNAL */
    output logic                                    bwd_valid_o,
    input  logic                                    bwd_ready_i,
    output cur_pkg::bwd_t                           bwd_o,
    input  logic                                    upd_rd_valid_i,
    output logic                                    upd_rd_ready_o,
    input  cur_pkg::rd_t                            upd_rd_i,
    output logic                                    upd_beat_valid_o,
    input  logic                                    upd_beat_ready_i,
    output cur_pkg::beat_t                          upd_beat_o,
    output logic            [cur_pkg::RowDataW-1:0] upd_beat_data_o,
    input  logic                                    upd_done_valid_i,
    output logic                                    upd_done_ready_o,
    input  cur_pkg::done_t                          upd_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // A build without the cache leaves the write port's snoop unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [        Cfg.ports-1:0] snoop_valid_i,
    output logic            [        Cfg.ports-1:0] snoop_ready_o,
    input  cur_pkg::snoop_t                         snoop_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  import cur_pkg::*;

  localparam int unsigned P = Cfg.ports;
  localparam int unsigned R = Cfg.reducers;
  localparam int unsigned LineBits = Cfg.lanes * FpW;

  // Job table and control
  job_t        [Cfg.jobs-1:0] job_table;
  logic                       job_start_valid;
  logic                       job_start_ready;
  logic        [    JobW-1:0] job_start;
  logic        [Cfg.jobs-1:0] abort;
  logic                       desc_rd_valid;
  logic                       desc_rd_ready;
  desc_rd_t                   desc_rd;
  logic                       desc_beat_valid;
  logic                       desc_beat_ready;
  desc_beat_t                 desc_beat;
  logic                       cpl_wr_valid;
  logic                       cpl_wr_ready;
  cpl_wr_t                    cpl_wr;
  logic                       cpl_resp_valid;
  logic                       cpl_resp_err;
  logic                       done_valid;
  logic                       done_ready;
  done_t                      done;
  logic                       upd_done_valid;
  // A build without the cache reads no control and drives no counter
  /* verilator lint_off UNUSEDSIGNAL */
  cache_ctrl_t                cache_ctrl;
  cache_cmd_t                 cache_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  cache_cnt_t  [       P-1:0] cache_cnt;

  assign job_table_o = job_table;
  assign abort_o     = abort;

  // Merge forward and backward completions, forward first
  cur_stream_merge #(
      .data_t(done_t)
  ) u_done_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .first_valid_i (done_valid_i),
      .first_ready_o (done_ready_o),
      .first_i       (done_i),
      .second_valid_i(upd_done_valid),
      .second_ready_o(upd_done_ready_o),
      .second_i      (upd_done_i),
      .out_valid_o   (done_valid),
      .out_ready_i   (done_ready),
      .out_o         (done)
  );

  cur_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .apb_req_i        (apb_req_i),
      .apb_rsp_o        (apb_rsp_o),
      .desc_rd_valid_o  (desc_rd_valid),
      .desc_rd_ready_i  (desc_rd_ready),
      .desc_rd_o        (desc_rd),
      .desc_beat_valid_i(desc_beat_valid),
      .desc_beat_ready_o(desc_beat_ready),
      .desc_beat_i      (desc_beat),
      .cpl_wr_valid_o   (cpl_wr_valid),
      .cpl_wr_ready_i   (cpl_wr_ready),
      .cpl_wr_o         (cpl_wr),
      .cpl_resp_valid_i (cpl_resp_valid),
      .cpl_resp_err_i   (cpl_resp_err),
      .job_table_o      (job_table),
      .job_start_valid_o(job_start_valid),
      .job_start_ready_i(job_start_ready),
      .job_start_o      (job_start),
      .abort_o          (abort),
      .done_valid_i     (done_valid),
      .done_ready_o     (done_ready),
      .done_i           (done),
      .irq_o            (irq_o),
      .cache_ctrl_o     (cache_ctrl),
      .cache_cmd_o      (cache_cmd),
      .cache_cnt_i      (cache_cnt)
  );

  // Offsets, indices and the index buffer
  logic              bag_valid;
  logic              bag_ready;
  bag_t              bag;
  logic              fetch_valid;
  logic              fetch_ready;
  fetch_t            fetch;
  logic              ready_valid;
  logic              ready_ready;
  logic   [WinW-1:0] ready_win;
  logic              grant_valid;
  logic              grant_ready;
  grant_t            grant;
  logic   [   P-1:0] quad_valid;
  logic   [   P-1:0] quad_ready;
  quad_t  [   P-1:0] quad;
  // The inference variant leaves the backward stream unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic              idx_bwd_valid;
  logic              idx_bwd_ready;
  bwd_t              idx_bwd;
  /* verilator lint_on UNUSEDSIGNAL */

  cur_idx #(
      .Cfg      (Cfg),
      .axi_req_t(idx_req_t),
      .axi_rsp_t(idx_rsp_t)
  ) u_idx (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .axi_req_o        (idx_axi_req_o),
      .axi_rsp_i        (idx_axi_rsp_i),
      .desc_rd_valid_i  (desc_rd_valid),
      .desc_rd_ready_o  (desc_rd_ready),
      .desc_rd_i        (desc_rd),
      .desc_beat_valid_o(desc_beat_valid),
      .desc_beat_ready_i(desc_beat_ready),
      .desc_beat_o      (desc_beat),
      .cpl_wr_valid_i   (cpl_wr_valid),
      .cpl_wr_ready_o   (cpl_wr_ready),
      .cpl_wr_i         (cpl_wr),
      .cpl_resp_valid_o (cpl_resp_valid),
      .cpl_resp_err_o   (cpl_resp_err),
      .job_table_i      (job_table),
      .job_start_valid_i(job_start_valid),
      .job_start_ready_o(job_start_ready),
      .job_start_i      (job_start),
      .abort_i          (abort),
      .bag_valid_o      (bag_valid),
      .bag_ready_i      (bag_ready),
      .bag_o            (bag),
      .fetch_valid_i    (fetch_valid),
      .fetch_ready_o    (fetch_ready),
      .fetch_i          (fetch),
      .ready_valid_o    (ready_valid),
      .ready_ready_i    (ready_ready),
      .ready_win_o      (ready_win),
      .grant_valid_i    (grant_valid),
      .grant_ready_o    (grant_ready),
      .grant_i          (grant),
      .quad_valid_o     (quad_valid),
      .quad_ready_i     (quad_ready),
      .quad_o           (quad),
      .bwd_valid_o      (idx_bwd_valid),
      .bwd_ready_i      (idx_bwd_ready),
      .bwd_o            (idx_bwd)
  );

  // Chunking, admission and slot choice
  logic                             adm_valid;
  logic                             adm_ready;
  adm_t                             adm;
  logic                             skip_valid;
  logic                             skip_ready;
  logic       [WinW-1:0]            skip_win;
  logic                             win_free;
  logic       [    15:0]            blocks_freed;
  logic       [   R-1:0]            slot_free_valid;
  slot_free_t [   R-1:0]            slot_free;
  logic       [   R-1:0]            line_done;
  logic       [   P-1:0]            stop_valid;
  stop_t      [   P-1:0]            stop;
  logic       [   P-1:0]            issued_valid;
  logic       [   P-1:0][ RedW-1:0] issued_reducer;
  logic       [   P-1:0][SlotW-1:0] issued_slot;

  cur_split #(
      .Cfg(Cfg)
  ) u_split (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_table_i      (job_table),
      .abort_i          (abort),
      .bag_valid_i      (bag_valid),
      .bag_ready_o      (bag_ready),
      .bag_i            (bag),
      .fetch_valid_o    (fetch_valid),
      .fetch_ready_i    (fetch_ready),
      .fetch_o          (fetch),
      .ready_valid_i    (ready_valid),
      .ready_ready_o    (ready_ready),
      .ready_win_i      (ready_win),
      .grant_valid_o    (grant_valid),
      .grant_ready_i    (grant_ready),
      .grant_o          (grant),
      .adm_valid_o      (adm_valid),
      .adm_ready_i      (adm_ready),
      .adm_o            (adm),
      .skip_valid_o     (skip_valid),
      .skip_ready_i     (skip_ready),
      .skip_win_o       (skip_win),
      .win_free_i       (win_free),
      .blocks_freed_i   (blocks_freed),
      .slot_free_valid_i(slot_free_valid),
      .slot_free_i      (slot_free),
      .line_done_i      (line_done),
      .stop_valid_i     (stop_valid),
      .stop_i           (stop),
      .issued_valid_i   (issued_valid),
      .issued_reducer_i (issued_reducer),
      .issued_slot_i    (issued_slot)
  );

  // Gather and reorder, one pair per port
  logic      [P-1:0]               rd_valid;
  logic      [P-1:0]               rd_ready;
  rd_t       [P-1:0]               rd;
  // A port leaves the valids of the reducers it does not feed unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [P-1:0][       R-1:0] port_beat_valid;
  logic      [P-1:0][       R-1:0] port_beat_ready;
  beat_t     [P-1:0]               port_beat;
  logic      [P-1:0][RowDataW-1:0] port_beat_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [P-1:0]               rob_rd_valid;
  logic      [P-1:0]               rob_rd_ready;
  rd_t       [P-1:0]               rob_rd;
  logic                            upd_rd_valid;
  // Port 0 alone serves the update unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [P-1:0]               rob_upd_beat_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [P-1:0]               rob_upd_beat_ready;
  row_req_t  [P-1:0]               rob_req;
  row_rsp_t  [P-1:0]               rob_rsp;
  // A build without the cache drops the side bits
  /* verilator lint_off UNUSEDSIGNAL */
  cache_ar_t [P-1:0]               rob_ar_side;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < P; p++) begin : g_port
    cur_gather #(
        .Cfg (Cfg),
        .Port(p)
    ) u_gather (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .job_table_i     (job_table),
        .quad_valid_i    (quad_valid[p]),
        .quad_ready_o    (quad_ready[p]),
        .quad_i          (quad[p]),
        .rd_valid_o      (rd_valid[p]),
        .rd_ready_i      (rd_ready[p]),
        .rd_o            (rd[p]),
        .stop_valid_o    (stop_valid[p]),
        .stop_o          (stop[p]),
        .issued_valid_o  (issued_valid[p]),
        .issued_reducer_o(issued_reducer[p]),
        .issued_slot_o   (issued_slot[p])
    );

    // Let update reads into port 0 only while gather 0 is idle
    if (p == 0) begin : g_upd_rd
      cur_stream_merge #(
          .data_t(rd_t)
      ) u_rd_merge (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .first_valid_i (rd_valid[p]),
          .first_ready_o (rd_ready[p]),
          .first_i       (rd[p]),
          .second_valid_i(upd_rd_valid),
          .second_ready_o(upd_rd_ready_o),
          .second_i      (upd_rd_i),
          .out_valid_o   (rob_rd_valid[p]),
          .out_ready_i   (rob_rd_ready[p]),
          .out_o         (rob_rd[p])
      );
    end else begin : g_gather_rd
      assign rob_upd_beat_ready[p] = 1'b0;
      assign rob_rd_valid[p]       = rd_valid[p];
      assign rob_rd[p]             = rd[p];
      assign rd_ready[p]           = rob_rd_ready[p];
    end

    cur_rob #(
        .Cfg      (Cfg),
        .Port     (p),
        .axi_req_t(row_req_t),
        .axi_rsp_t(row_rsp_t)
    ) u_rob (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .job_table_i     (job_table),
        .rd_valid_i      (rob_rd_valid[p]),
        .rd_ready_o      (rob_rd_ready[p]),
        .rd_i            (rob_rd[p]),
        .axi_req_o       (rob_req[p]),
        .ar_side_o       (rob_ar_side[p]),
        .axi_rsp_i       (rob_rsp[p]),
        .beat_valid_o    (port_beat_valid[p]),
        .beat_ready_i    (port_beat_ready[p]),
        .beat_o          (port_beat[p]),
        .beat_data_o     (port_beat_data[p]),
        .upd_beat_valid_o(rob_upd_beat_valid[p]),
        .upd_beat_ready_i(rob_upd_beat_ready[p])
    );

    // Place the hot-row cache between the reorder buffer and the port
    if (Cfg.cache_lines > 0) begin : g_cache
      cur_cache #(
          .Cfg      (Cfg),
          .Port     (p),
          .axi_req_t(row_req_t),
          .axi_rsp_t(row_rsp_t)
      ) u_cache (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .rob_req_i    (rob_req[p]),
          .rob_ar_side_i(rob_ar_side[p]),
          .rob_rsp_o    (rob_rsp[p]),
          .mem_req_o    (row_axi_req_o[p]),
          .mem_rsp_i    (row_axi_rsp_i[p]),
          .ctrl_i       (cache_ctrl),
          .cmd_i        (cache_cmd),
          .cnt_o        (cache_cnt[p]),
          .snoop_valid_i(snoop_valid_i[p]),
          .snoop_ready_o(snoop_ready_o[p]),
          .snoop_i      (snoop_i)
      );
    end else begin : g_direct
      assign row_axi_req_o[p] = rob_req[p];
      assign rob_rsp[p]       = row_axi_rsp_i[p];
      assign cache_cnt[p]     = '0;
      assign snoop_ready_o[p] = 1'b1;
    end
  end

  // Unpack and reduce, one pair per reducer
  logic   [R-1:0]               beat_valid;
  logic   [R-1:0]               beat_ready;
  beat_t  [R-1:0]               beat;
  logic   [R-1:0][RowDataW-1:0] beat_data;
  logic   [R-1:0]               line_valid;
  logic   [R-1:0]               line_ready;
  line_t  [R-1:0]               line;
  logic   [R-1:0][LineBits-1:0] line_data;
  logic   [R-1:0]               drain_valid;
  logic   [R-1:0]               drain_ready;
  drain_t [R-1:0]               drain;
  logic   [R-1:0][LineBits-1:0] drain_data;

  // Route each port to its reducers
  // Reducer r takes port r mod P, or every port p with p mod R = r when R < P.
  for (genvar p = 0; p < P; p++) begin : g_route_port
    for (genvar r = 0; r < R; r++) begin : g_route_reducer
      localparam bit Connected = (R >= P) ? (r % P == p) : (p % R == r);
      if (!Connected) begin : g_idle
        assign port_beat_ready[p][r] = 1'b0;
      end
    end
  end

  for (genvar r = 0; r < R; r++) begin : g_reducer
    localparam int unsigned Feeds = (R >= P) ? 1 : (P - r + R - 1) / R;

    logic  [Feeds-1:0]               feed_valid;
    logic  [Feeds-1:0]               feed_ready;
    beat_t [Feeds-1:0]               feed_beat;
    logic  [Feeds-1:0][RowDataW-1:0] feed_data;

    for (genvar k = 0; k < Feeds; k++) begin : g_feed
      localparam int unsigned Port = (R >= P) ? r % P : r + k * R;

      assign feed_valid[k]            = port_beat_valid[Port][r];
      assign feed_beat[k]             = port_beat[Port];
      assign feed_data[k]             = port_beat_data[Port];
      assign port_beat_ready[Port][r] = feed_ready[k];
    end

    cur_row_arb #(
        .Inputs(Feeds)
    ) u_row_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (feed_valid),
        .in_ready_o (feed_ready),
        .in_beat_i  (feed_beat),
        .in_data_i  (feed_data),
        .out_valid_o(beat_valid[r]),
        .out_ready_i(beat_ready[r]),
        .out_beat_o (beat[r]),
        .out_data_o (beat_data[r])
    );

    cur_unpack #(
        .Cfg(Cfg)
    ) u_unpack (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .job_table_i (job_table),
        .beat_valid_i(beat_valid[r]),
        .beat_ready_o(beat_ready[r]),
        .beat_i      (beat[r]),
        .beat_data_i (beat_data[r]),
        .line_valid_o(line_valid[r]),
        .line_ready_i(line_ready[r]),
        .line_o      (line[r]),
        .line_data_o (line_data[r])
    );

    cur_reduce #(
        .Cfg(Cfg)
    ) u_reduce (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .job_table_i      (job_table),
        .line_valid_i     (line_valid[r]),
        .line_ready_o     (line_ready[r]),
        .line_i           (line[r]),
        .line_data_i      (line_data[r]),
        .drain_valid_o    (drain_valid[r]),
        .drain_ready_i    (drain_ready[r]),
        .drain_o          (drain[r]),
        .drain_data_o     (drain_data[r]),
        .slot_free_valid_o(slot_free_valid[r]),
        .slot_free_o      (slot_free[r]),
        .line_done_o      (line_done[r])
    );
  end

  // Merge tree and post-processing
  logic                   pooled_valid;
  logic                   pooled_ready;
  pooled_t                pooled;
  logic    [LineBits-1:0] pooled_data;

  cur_merge #(
      .Cfg(Cfg)
  ) u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_table_i   (job_table),
      .adm_valid_i   (adm_valid),
      .adm_ready_o   (adm_ready),
      .adm_i         (adm),
      .skip_valid_i  (skip_valid),
      .skip_ready_o  (skip_ready),
      .skip_win_i    (skip_win),
      .drain_valid_i (drain_valid),
      .drain_ready_o (drain_ready),
      .drain_i       (drain),
      .drain_data_i  (drain_data),
      .win_free_o    (win_free),
      .blocks_freed_o(blocks_freed),
      .pooled_valid_o(pooled_valid),
      .pooled_ready_i(pooled_ready),
      .pooled_o      (pooled),
      .pooled_data_o (pooled_data)
  );

  cur_post #(
      .Cfg(Cfg)
  ) u_post (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_table_i   (job_table),
      .pooled_valid_i(pooled_valid),
      .pooled_ready_o(pooled_ready),
      .pooled_i      (pooled),
      .pooled_data_i (pooled_data),
      .obeat_valid_o (obeat_valid_o),
      .obeat_ready_i (obeat_ready_i),
      .obeat_o       (obeat_o),
      .obeat_data_o  (obeat_data_o)
  );

  // Training ports, tied off in the inference variant
  if (Cfg.training) begin : g_training
    assign upd_rd_valid          = upd_rd_valid_i;
    assign upd_done_valid        = upd_done_valid_i;
    assign bwd_valid_o           = idx_bwd_valid;
    assign bwd_o                 = idx_bwd;
    assign idx_bwd_ready         = bwd_ready_i;
    assign upd_beat_valid_o      = rob_upd_beat_valid[0];
    assign upd_beat_o            = port_beat[0];
    assign upd_beat_data_o       = port_beat_data[0];
    assign rob_upd_beat_ready[0] = upd_beat_ready_i;
  end else begin : g_inference
    assign upd_rd_valid          = 1'b0;
    assign upd_done_valid        = 1'b0;
    assign bwd_valid_o           = 1'b0;
    assign bwd_o                 = '0;
    assign idx_bwd_ready         = 1'b0;
    assign upd_beat_valid_o      = 1'b0;
    assign upd_beat_o            = '0;
    assign upd_beat_data_o       = '0;
    assign rob_upd_beat_ready[0] = 1'b0;

`ifndef SYNTHESIS
    a_no_update_beats :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !rob_upd_beat_valid[0]);
`endif
  end

`ifndef SYNTHESIS
  // Snoop only in the training variant, and only on builds with the cache
  if (!Cfg.training || Cfg.cache_lines == 0) begin : g_no_snoop
    a_no_snoop :
    assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_valid_i == '0);
  end

  a_rd_merge_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({rd_valid[0], upd_rd_valid}));
  a_done_merge_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({done_valid_i, upd_done_valid}));
`endif

endmodule
