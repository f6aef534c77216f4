// Backward update unit

module cur_update #(
    parameter cur_pkg::cfg_t Cfg = cur_pkg::CfgTraining
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  cur_pkg::job_t   [         Cfg.jobs-1:0] job_table_i,
    input  logic            [         Cfg.jobs-1:0] abort_i,
    input  logic                                    bwd_valid_i,
    output logic                                    bwd_ready_o,
    input  cur_pkg::bwd_t                           bwd_i,
    output logic                                    rd_valid_o,
    input  logic                                    rd_ready_i,
    output cur_pkg::rd_t                            rd_o,
    input  logic                                    beat_valid_i,
    output logic                                    beat_ready_o,
    input  cur_pkg::beat_t                          beat_i,
    input  logic            [cur_pkg::RowDataW-1:0] beat_data_i,
    input  logic                                    port_r_valid_i,
    input  logic                                    port_r_ready_i,
    input  logic                                    port_r_error_i,
    output logic                                    wcmd_valid_o,
    input  logic                                    wcmd_ready_i,
    output cur_pkg::wcmd_t                          wcmd_o,
    output logic                                    wdata_valid_o,
    input  logic                                    wdata_ready_i,
    output cur_pkg::wdata_t                         wdata_o,
    input  logic                                    wresp_valid_i,
    input  cur_pkg::wresp_t                         wresp_i,
    output logic                                    done_valid_o,
    input  logic                                    done_ready_i,
    output cur_pkg::done_t                          done_o
);

  import cur_pkg::*;
  import cur_update_pkg::*;

  localparam int unsigned Entries = HazardEntries;
  localparam int unsigned HandleW = GradSlotW;
  localparam int unsigned Depth = 128;

  // Job fields and halt
  logic    [   JobW-1:0] job;
  logic                  weighted;
  logic                  bf16;
  logic    [   DimW-1:0] dim;
  logic    [    FpW-1:0] lr;
  logic    [    FpW-1:0] eps;
  logic                  halt;
  logic                  finish;

  // Index checks, gradient loads and lookahead
  logic                  load_valid;
  logic                  load_ready;
  gload_t                load;
  logic                  gready_valid;
  logic                  gready_ready;
  gready_t               gready;
  logic                  free_valid;
  logic    [HandleW-1:0] free_slot;
  logic                  upd_valid;
  logic                  upd_ready;
  logic    [ IndexW-1:0] upd_index;
  claim_t                upd_claim;
  logic                  used_valid;
  logic    [HandleW-1:0] used_handle;
  logic                  new_valid;
  logic    [HandleW-1:0] new_handle;
  logic                  front_stop_valid;
  status_e               front_stop_status;
  logic    [   BagW-1:0] front_stop_bag;
  logic    [       31:0] front_stop_pos;
  logic                  front_stop_halt;
  logic                  end_seen;
  status_e               end_status;
  logic    [   BagW-1:0] end_bag;
  logic                  zeroed;
  logic                  quiet;

  cur_update_ctl_front #(
      .Cfg(Cfg)
  ) u_front (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_table_i  (job_table_i),
      .abort_i      (abort_i),
      .bwd_valid_i  (bwd_valid_i),
      .bwd_ready_o  (bwd_ready_o),
      .bwd_i        (bwd_i),
      .load_valid_o (load_valid),
      .load_ready_i (load_ready),
      .load_o       (load),
      .ready_valid_i(gready_valid),
      .ready_ready_o(gready_ready),
      .ready_i      (gready),
      .free_valid_o (free_valid),
      .free_slot_o  (free_slot),
      .upd_valid_o  (upd_valid),
      .upd_ready_i  (upd_ready),
      .upd_index_o  (upd_index),
      .upd_handle_o (upd_claim.handle),
      .upd_slot_o   (upd_claim.slot),
      .upd_scale_o  (upd_claim.scale),
      .upd_bag_o    (upd_claim.bag),
      .upd_pos_o    (upd_claim.pos),
      .used_valid_i (used_valid),
      .used_handle_i(used_handle),
      .new_valid_o  (new_valid),
      .new_handle_o (new_handle),
      .halt_i       (halt),
      .finish_i     (finish),
      .stop_valid_o (front_stop_valid),
      .stop_status_o(front_stop_status),
      .stop_bag_o   (front_stop_bag),
      .stop_pos_o   (front_stop_pos),
      .stop_halt_o  (front_stop_halt),
      .end_o        (end_seen),
      .end_status_o (end_status),
      .end_bag_o    (end_bag),
      .zeroed_o     (zeroed),
      .job_o        (job),
      .quiet_o      (quiet)
  );

  assign upd_claim.index = upd_index[31:0];

  // Hazard table
  logic              claim_valid;
  logic              claim_ready;
  logic   [HazW-1:0] claim_entry;
  claim_t            claim;
  logic              release_valid;
  logic   [HazW-1:0] release_entry;
  logic              table_idle;

  cur_update_hazard #(
      .Entries(Entries),
      .Places (ParkedEntries),
      .IndexW (IndexW),
      .data_t (claim_t)
  ) u_hazard (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (upd_valid),
      .in_ready_o     (upd_ready),
      .in_index_i     (upd_index),
      .in_data_i      (upd_claim),
      .out_valid_o    (claim_valid),
      .out_ready_i    (claim_ready),
      .out_entry_o    (claim_entry),
      .out_data_o     (claim),
      /* verilator lint_off PINCONNECTEMPTY */
      .out_woken_o    (),
      .parked_o       (),
      /* verilator lint_on PINCONNECTEMPTY */
      .release_valid_i(release_valid),
      .release_entry_i(release_entry),
      .idle_o         (table_idle)
  );

  // Row reads waiting for the read port
  logic      row_push;
  row_item_t row_in;
  logic      row_valid;
  row_item_t row_head;
  logic      row_pop;
  logic      row_room;

  cur_update_queue #(
      .data_t(row_item_t),
      .Depth (Depth)
  ) u_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (row_push),
      .in_ready_o (row_room),
      .in_data_i  (row_in),
      .out_valid_o(row_valid),
      .out_ready_i(row_pop),
      .out_data_o (row_head)
  );

  // Adagrad state reads, S, rate chain and state writes
  logic                issue_valid;
  logic                issue_room;
  logic  [   HazW-1:0] issue_entry;
  logic  [HandleW-1:0] issue_handle;
  logic  [HandleW-1:0] issue_slot;
  logic  [    FpW-1:0] issue_scale;
  logic  [  AddrW-1:0] row_addr;
  logic  [  AddrW-1:0] state_addr;
  logic                state_rd_valid;
  logic                state_rd_pop;
  logic                state_rd_fire;
  logic  [   HazW-1:0] state_rd_entry;
  logic  [  AddrW-1:0] state_rd_addr;
  logic                state_beat;
  logic  [    FpW-1:0] state_beat_value;
  logic                state_beat_err;
  logic                sum_req_valid;
  logic                sum_req_go;
  logic                sum_req_ready;
  sreq_t               sum_req;
  logic                sum_res_valid;
  sres_t               sum_res;
  logic                pend_pop;
  logic                flush_ready;
  logic                flush;
  logic  [   HazW-1:0] flush_entry;
  logic                rate_valid;
  logic  [   HazW-1:0] rate_entry;
  logic  [  AddrW-1:0] rate_row_addr;
  logic  [HandleW-1:0] rate_slot;
  logic  [    FpW-1:0] rate_scale;
  logic  [    FpW-1:0] rate;
  logic                rate_pop;
  logic                wstate_valid;
  logic                wstate_pop;
  logic  [   HazW-1:0] wstate_entry;
  logic  [  AddrW-1:0] wstate_addr;
  logic  [    FpW-1:0] wstate_value;
  logic                adagrad_busy;

  cur_update_ctl_adagrad #(
      .Depth(Depth)
  ) u_adagrad (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .halt_i            (halt),
      .weighted_i        (weighted),
      .job_i             (job),
      .lr_i              (lr),
      .eps_i             (eps),
      .dim_i             (dim),
      .new_valid_i       (new_valid),
      .new_handle_i      (new_handle),
      .issue_valid_i     (issue_valid),
      .issue_room_o      (issue_room),
      .issue_entry_i     (issue_entry),
      .issue_handle_i    (issue_handle),
      .issue_slot_i      (issue_slot),
      .issue_scale_i     (issue_scale),
      .row_addr_i        (row_addr),
      .state_addr_i      (state_addr),
      .state_rd_valid_o  (state_rd_valid),
      .state_rd_pop_i    (state_rd_pop),
      .state_rd_fire_i   (state_rd_fire),
      .state_rd_entry_o  (state_rd_entry),
      .state_rd_addr_o   (state_rd_addr),
      .state_beat_i      (state_beat),
      .state_beat_value_i(state_beat_value),
      .state_beat_err_i  (state_beat_err),
      .sum_req_valid_o   (sum_req_valid),
      .sum_req_ready_i   (sum_req_ready),
      .sum_req_o         (sum_req),
      .sum_res_valid_i   (sum_res_valid),
      .sum_res_i         (sum_res),
      .pend_pop_o        (pend_pop),
      .flush_ready_o     (flush_ready),
      .flush_i           (flush),
      .flush_entry_o     (flush_entry),
      .rate_valid_o      (rate_valid),
      .rate_entry_o      (rate_entry),
      .rate_row_addr_o   (rate_row_addr),
      .rate_slot_o       (rate_slot),
      .rate_scale_o      (rate_scale),
      .rate_o            (rate),
      .row_pop_i         (rate_pop),
      .wstate_valid_o    (wstate_valid),
      .wstate_pop_i      (wstate_pop),
      .wstate_entry_o    (wstate_entry),
      .wstate_addr_o     (wstate_addr),
      .wstate_value_o    (wstate_value),
      .busy_o            (adagrad_busy)
  );

  // Gradient rows
  logic                   grad_rd_valid;
  logic                   grad_rd_ready;
  rd_t                    grad_rd;
  logic                   grad_beat_valid;
  logic                   grad_beat_ready;
  logic                   row_line_valid;
  logic                   row_line_ready;
  gline_t                 row_line;
  logic                   row_gline_valid;
  logic   [LineDataW-1:0] row_gline_data;
  logic                   sum_line_valid;
  logic                   sum_line_ready;
  gline_t                 sum_line;
  logic                   sum_gline_valid;
  logic   [LineDataW-1:0] sum_gline_data;

  cur_update_grad #(
      .Cfg(Cfg)
  ) u_grad (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_table_i      (job_table_i),
      .load_valid_i     (load_valid),
      .load_ready_o     (load_ready),
      .load_i           (load),
      .ready_valid_o    (gready_valid),
      .ready_ready_i    (gready_ready),
      .ready_o          (gready),
      .free_valid_i     (free_valid),
      .free_slot_i      (free_slot),
      .rd_valid_o       (grad_rd_valid),
      .rd_ready_i       (grad_rd_ready),
      .rd_o             (grad_rd),
      .beat_valid_i     (grad_beat_valid),
      .beat_ready_o     (grad_beat_ready),
      .beat_i           (beat_i),
      .beat_data_i      (beat_data_i),
      .row_line_valid_i (row_line_valid),
      .row_line_ready_o (row_line_ready),
      .row_line_i       (row_line),
      .row_gline_valid_o(row_gline_valid),
      .row_gline_data_o (row_gline_data),
      .sum_line_valid_i (sum_line_valid),
      .sum_line_ready_o (sum_line_ready),
      .sum_line_i       (sum_line),
      .sum_gline_valid_o(sum_gline_valid),
      .sum_gline_data_o (sum_gline_data)
  );

  // Ordered sum of squares
  cur_update_sum #(
      .Cfg(Cfg)
  ) u_sum (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_table_i  (job_table_i),
      .req_valid_i  (sum_req_go),
      .req_ready_o  (sum_req_ready),
      .req_i        (sum_req),
      .res_valid_o  (sum_res_valid),
      .res_ready_i  (1'b1),
      .res_o        (sum_res),
      .line_valid_o (sum_line_valid),
      .line_ready_i (sum_line_ready),
      .line_o       (sum_line),
      .gline_valid_i(sum_gline_valid),
      .gline_data_i (sum_gline_data)
  );

  // Row path
  logic   ctx_valid;
  logic   ctx_ready;
  rctx_t  ctx;
  logic   row_beat_valid;
  logic   row_beat_ready;
  logic   row_wcmd_valid;
  logic   row_wcmd_ready;
  wcmd_t  row_wcmd;
  logic   row_wdata_valid;
  logic   row_wdata_ready;
  wdata_t row_wdata;
  logic   rdone_valid;
  rdone_t rdone;

  cur_update_row #(
      .Cfg(Cfg)
  ) u_row (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctx_valid_i  (ctx_valid),
      .ctx_ready_o  (ctx_ready),
      .ctx_i        (ctx),
      .beat_valid_i (row_beat_valid),
      .beat_ready_o (row_beat_ready),
      .beat_i       (beat_i),
      .beat_data_i  (beat_data_i),
      .line_valid_o (row_line_valid),
      .line_ready_i (row_line_ready),
      .line_o       (row_line),
      .gline_valid_i(row_gline_valid),
      .gline_data_i (row_gline_data),
      .wcmd_valid_o (row_wcmd_valid),
      .wcmd_ready_i (row_wcmd_ready),
      .wcmd_o       (row_wcmd),
      .wdata_valid_o(row_wdata_valid),
      .wdata_ready_i(row_wdata_ready),
      .wdata_o      (row_wdata),
      .done_valid_o (rdone_valid),
      .done_o       (rdone)
  );

  // Merge gradient, row and state reads
  logic piece;
  logic row_drop;

  cur_update_ctl_read u_read (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .halt_i       (halt),
      .job_i        (job),
      .bf16_i       (bf16),
      .dim_i        (dim),
      .grad_valid_i (grad_rd_valid),
      .grad_ready_o (grad_rd_ready),
      .grad_i       (grad_rd),
      .row_valid_i  (row_valid),
      .row_pop_o    (row_pop),
      .row_drop_i   (row_drop),
      .row_entry_i  (row_head.entry),
      .row_addr_i   (row_head.addr),
      .row_slot_i   (row_head.slot),
      .row_scale_i  (row_head.scale),
      .row_rate_i   (row_head.rate),
      .state_valid_i(state_rd_valid),
      .state_pop_o  (state_rd_pop),
      .state_fire_o (state_rd_fire),
      .state_entry_i(state_rd_entry),
      .state_addr_i (state_rd_addr),
      .ctx_valid_o  (ctx_valid),
      .ctx_ready_i  (ctx_ready),
      .ctx_o        (ctx),
      .rd_valid_o   (rd_valid_o),
      .rd_ready_i   (rd_ready_i),
      .rd_o         (rd_o),
      .piece_o      (piece)
  );

  // Merge row and state writes
  logic swallow_ready;
  logic swallow;
  logic drop_ready;
  logic drop;
  logic writes_busy;

  cur_update_ctl_write u_write (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .halt_i          (halt),
      .row_cmd_valid_i (row_wcmd_valid),
      .row_cmd_ready_o (row_wcmd_ready),
      .row_cmd_i       (row_wcmd),
      .row_data_valid_i(row_wdata_valid),
      .row_data_ready_o(row_wdata_ready),
      .row_data_i      (row_wdata),
      .state_valid_i   (wstate_valid),
      .state_pop_o     (wstate_pop),
      .state_entry_i   (wstate_entry),
      .state_addr_i    (wstate_addr),
      .state_value_i   (wstate_value),
      .swallow_ready_o (swallow_ready),
      .swallow_i       (swallow),
      .drop_ready_o    (drop_ready),
      .drop_i          (drop),
      .wcmd_valid_o    (wcmd_valid_o),
      .wcmd_ready_i    (wcmd_ready_i),
      .wcmd_o          (wcmd_o),
      .wdata_valid_o   (wdata_valid_o),
      .wdata_ready_i   (wdata_ready_i),
      .wdata_o         (wdata_o),
      .busy_o          (writes_busy)
  );

  // Issue, beat routing, releases, errors and completion
  cur_update_ctl_job #(
      .Cfg(Cfg)
  ) u_ctl_job (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .job_table_i        (job_table_i),
      .job_i              (job),
      .weighted_o         (weighted),
      .bf16_o             (bf16),
      .dim_o              (dim),
      .lr_o               (lr),
      .eps_o              (eps),
      .halt_o             (halt),
      .finish_o           (finish),
      .front_stop_valid_i (front_stop_valid),
      .front_stop_status_i(front_stop_status),
      .front_stop_bag_i   (front_stop_bag),
      .front_stop_pos_i   (front_stop_pos),
      .front_stop_halt_i  (front_stop_halt),
      .end_i              (end_seen),
      .end_status_i       (end_status),
      .end_bag_i          (end_bag),
      .zeroed_i           (zeroed),
      .quiet_i            (quiet),
      .new_valid_i        (new_valid),
      .used_valid_o       (used_valid),
      .used_handle_o      (used_handle),
      .claim_valid_i      (claim_valid),
      .claim_ready_o      (claim_ready),
      .claim_entry_i      (claim_entry),
      .claim_i            (claim),
      .table_idle_i       (table_idle),
      .release_valid_o    (release_valid),
      .release_entry_o    (release_entry),
      .issue_valid_o      (issue_valid),
      .issue_room_i       (issue_room),
      .issue_entry_o      (issue_entry),
      .issue_handle_o     (issue_handle),
      .issue_slot_o       (issue_slot),
      .issue_scale_o      (issue_scale),
      .row_addr_o         (row_addr),
      .state_addr_o       (state_addr),
      .state_beat_o       (state_beat),
      .state_beat_value_o (state_beat_value),
      .state_beat_err_o   (state_beat_err),
      .sum_req_valid_i    (sum_req_valid),
      .sum_req_valid_o    (sum_req_go),
      .pend_pop_i         (pend_pop),
      .flush_ready_i      (flush_ready),
      .flush_o            (flush),
      .flush_entry_i      (flush_entry),
      .rate_valid_i       (rate_valid),
      .rate_entry_i       (rate_entry),
      .rate_row_addr_i    (rate_row_addr),
      .rate_slot_i        (rate_slot),
      .rate_scale_i       (rate_scale),
      .rate_i             (rate),
      .rate_pop_o         (rate_pop),
      .wstate_entry_i     (wstate_entry),
      .adagrad_busy_i     (adagrad_busy),
      .row_push_o         (row_push),
      .row_room_i         (row_room),
      .row_o              (row_in),
      .row_valid_i        (row_valid),
      .row_entry_i        (row_head.entry),
      .row_pop_i          (row_pop),
      .row_drop_o         (row_drop),
      .piece_i            (piece),
      .rd_valid_i         (rd_valid_o),
      .port_r_valid_i     (port_r_valid_i),
      .port_r_ready_i     (port_r_ready_i),
      .port_r_error_i     (port_r_error_i),
      .beat_valid_i       (beat_valid_i),
      .beat_ready_o       (beat_ready_o),
      .beat_i             (beat_i),
      .beat_data_i        (beat_data_i),
      .grad_beat_valid_o  (grad_beat_valid),
      .grad_beat_ready_i  (grad_beat_ready),
      .row_beat_valid_o   (row_beat_valid),
      .row_beat_ready_i   (row_beat_ready),
      .ctx_valid_i        (ctx_valid),
      .rdone_valid_i      (rdone_valid),
      .rdone_i            (rdone),
      .swallow_entry_i    (row_wcmd.tag[HazW-1:0]),
      .swallow_ready_i    (swallow_ready),
      .swallow_o          (swallow),
      .drop_ready_i       (drop_ready),
      .drop_o             (drop),
      .writes_busy_i      (writes_busy),
      .wresp_valid_i      (wresp_valid_i),
      .wresp_i            (wresp_i),
      .done_valid_o       (done_valid_o),
      .done_ready_i       (done_ready_i),
      .done_o             (done_o)
  );

`ifndef SYNTHESIS
  // Handshakes hold while stalled
  a_bwd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bwd_valid_i && !bwd_ready_o |=> bwd_valid_i && $stable(
      bwd_i
  ));

  // Mark the entries whose first row beat or state read failed until they are released. A row
  // whose later beat fails may already have its command out, and sends the rest unstrobed.
  logic [Entries-1:0] row_failed_q;
  logic [Entries-1:0] state_failed_q;
  logic               wcmd_held_q;
  logic               beat_failed;
  logic [   HazW-1:0] beat_entry;
  logic [   HazW-1:0] wcmd_entry;
  logic               wcmd_row;

  assign beat_failed = beat_valid_i && (beat_i.status == StatusReadError);
  assign beat_entry  = beat_i.win[HazW-1:0];
  assign wcmd_entry  = wcmd_o.tag[HazW-1:0];
  assign wcmd_row    = wcmd_o.tag[WrTagW-1:HazW] == WrTagRow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_failed_q   <= '0;
      state_failed_q <= '0;
      wcmd_held_q    <= 1'b0;
    end else begin
      if (release_valid) begin
        row_failed_q[release_entry]   <= 1'b0;
        state_failed_q[release_entry] <= 1'b0;
      end
      if (beat_failed && (beat_i.slot == UpdRdRow) && beat_i.row_first) begin
        row_failed_q[beat_entry] <= 1'b1;
      end
      if (beat_failed && (beat_i.slot == UpdRdState)) begin
        state_failed_q[beat_entry] <= 1'b1;
      end
      wcmd_held_q <= wcmd_valid_o && !wcmd_ready_i;
    end
  end

  // No write command is raised for such a row or state word
  a_failed_row_unwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wcmd_valid_o && !wcmd_held_q && wcmd_row |-> !row_failed_q[wcmd_entry]);

  a_failed_state_unwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wcmd_valid_o && !wcmd_held_q && !wcmd_row |-> !state_failed_q[wcmd_entry]);

  // Count state reads sent and not yet answered
  localparam int unsigned ReadsW = 16;

  logic [ReadsW-1:0] state_reads_q;
  logic              state_read_sent;

  assign state_read_sent = rd_valid_o && rd_ready_i && (rd_o.slot == UpdRdState);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_reads_q <= '0;
    end else begin
      state_reads_q <= state_reads_q + ReadsW'(state_read_sent) - ReadsW'(state_beat);
    end
  end

  // A halt drops only reads not yet sent. Every sent state read reports its beat, and so its
  // error, before the job completes, because the record takes the earliest failing position.
  a_state_reads_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish |-> state_reads_q == '0);

  a_state_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_beat |-> state_reads_q != '0);
`endif

endmodule
