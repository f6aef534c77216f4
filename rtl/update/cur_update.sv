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

  localparam int unsigned JobIdxW = $clog2(Cfg.jobs);
  localparam int unsigned Entries = HazardEntries;
  localparam int unsigned HandleW = GradSlotW;
  localparam int unsigned Depth = 128;
  localparam int unsigned CreditW = $clog2(Depth + 1);
  localparam int unsigned Stages = 6;
  localparam int unsigned RowsW = 16;

  // Claimed update, as parked in the table
  typedef struct packed {
    logic [31:0]        index;
    logic [HandleW-1:0] handle;
    logic [HandleW-1:0] slot;
    logic [FpW-1:0]     scale;
    logic [BagW-1:0]    bag;
    logic [31:0]        pos;
  } claim_t;

  // Row read waiting for the read port
  typedef struct packed {
    logic [HazW-1:0]    entry;
    logic [AddrW-1:0]   addr;
    logic [HandleW-1:0] slot;
    logic [FpW-1:0]     scale;
    logic [FpW-1:0]     rate;
  } row_item_t;

  // Job fields; the descriptor is read in part
  logic  [JobW-1:0] job;
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t            desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             adagrad;
  logic             weighted;

  assign desc     = job_table_i[JobIdxW'(job)].desc;
  assign adagrad  = desc.adagrad;
  assign weighted = (desc.pool == PoolWeighted);

  // Earliest failing position and halt
  logic                  stop_q;
  status_e               stop_status_q;
  logic    [   BagW-1:0] stop_bag_q;
  logic    [       31:0] stop_pos_q;
  logic                  halt_q;
  logic                  finish;
  logic                  complete;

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
      .halt_i       (halt_q),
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
  logic              freed;
  logic   [HazW-1:0] freed_entry;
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

  // Bag handle of each entry, for gradient use
  logic [Entries-1:0][HandleW-1:0] owner_handle_q;

  // Credits of the row queue (SGD) or the pending queue (Adagrad)
  logic [CreditW-1:0]              issue_credit_q;
  logic                            issue_pop;
  logic                            claim_take;
  logic                            claim_drop;
  logic                            drain_claim;

  assign claim_take  = claim_valid && !halt_q && (issue_credit_q < CreditW'(Depth));
  assign claim_drop  = claim_valid && halt_q && drain_claim;
  assign claim_ready = claim_take || claim_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_credit_q <= '0;
    end else begin
      issue_credit_q <= issue_credit_q + CreditW'(claim_take) - CreditW'(issue_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (claim_take) begin
      owner_handle_q[claim_entry] <= claim.handle;
    end
  end

  // Compute row and state addresses. The row multiply takes 16x8 partial products, then 16x16
  // products, then the cross terms beside the table base added to the outer products. The stride
  // and the base are taken from the job table a cycle ahead, to keep the table select out of the
  // adds. The low half's carries reach the high half a stage later, so no stage of the row
  // address holds more than one 32-bit add.
  logic   [      31:0]                 stride_q;
  logic   [Stages-1:0]                 pipe_valid_q;
  logic   [Stages-1:0][HazW-1:0]       pipe_entry_q;
  claim_t [Stages-1:0]                 pipe_claim_q;
  logic   [       1:0][     3:0][23:0] part_q;
  logic   [       1:0][     1:0][31:0] prod_q;
  logic   [ AddrW-1:0]                 base_q;
  logic   [      32:0]                 mid_q;
  logic   [      32:0]                 low_q;
  logic   [      31:0]                 high_q;
  logic   [      33:0]                 low_sum_q;
  logic   [      31:0]                 high_sum_q;
  logic   [ AddrW-1:0]                 row_addr_q;
  logic   [ AddrW-1:0]                 state_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[Stages-2:0], claim_take};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_entry_q[0] <= claim_entry;
    pipe_claim_q[0] <= claim;
    stride_q        <= desc.row_stride;
    for (int s = 1; s < Stages; s++) begin
      pipe_entry_q[s] <= pipe_entry_q[s-1];
      pipe_claim_q[s] <= pipe_claim_q[s-1];
    end
    for (int h = 0; h < 2; h++) begin
      for (int q = 0; q < 4; q++) begin
        part_q[h][q] <= 24'(pipe_claim_q[0].index[16*h+:16]) * 24'(stride_q[8*q+:8]);
      end
    end
    for (int h = 0; h < 2; h++) begin
      for (int k = 0; k < 2; k++) begin
        prod_q[h][k] <= 32'(part_q[h][2*k]) + {part_q[h][2*k+1], 8'd0};
      end
    end
    base_q       <= desc.table_base;
    mid_q        <= 33'(prod_q[0][1]) + 33'(prod_q[1][0]);
    low_q        <= 33'(prod_q[0][0]) + 33'(base_q[31:0]);
    high_q       <= prod_q[1][1] + base_q[63:32];
    low_sum_q    <= 34'(low_q) + 34'({mid_q[15:0], 16'd0});
    high_sum_q   <= high_q + 32'(mid_q[32:16]);
    row_addr_q   <= {high_sum_q + 32'(low_sum_q[33:32]), low_sum_q[31:0]};
    state_addr_q <= desc.state_base + {30'd0, pipe_claim_q[4].index, 2'b00};
  end

  // Issue a claimed update
  logic              issue_valid;
  logic   [HazW-1:0] issue_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  claim_t            issue_claim;
  /* verilator lint_on UNUSEDSIGNAL */

  assign issue_valid = pipe_valid_q[Stages-1];
  assign issue_entry = pipe_entry_q[Stages-1];
  assign issue_claim = pipe_claim_q[Stages-1];

  // Queue row reads. SGD rows come from the issue pipeline and Adagrad rows from the rate chain.
  logic                    row_push;
  row_item_t               row_in;
  logic                    row_valid;
  row_item_t               row_head;
  logic                    row_pop;
  logic                    row_room;
  logic                    rate_valid;
  logic      [   HazW-1:0] rate_entry;
  logic      [  AddrW-1:0] rate_row_addr;
  logic      [HandleW-1:0] rate_slot;
  logic      [    FpW-1:0] rate_scale;
  logic      [    FpW-1:0] rate;

  always_comb begin
    if (adagrad) begin
      row_push     = rate_valid;
      row_in.entry = rate_entry;
      row_in.addr  = rate_row_addr;
      row_in.slot  = rate_slot;
      row_in.scale = rate_scale;
      row_in.rate  = rate;
    end else begin
      row_push     = issue_valid;
      row_in.entry = issue_entry;
      row_in.addr  = row_addr_q;
      row_in.slot  = issue_claim.slot;
      row_in.scale = issue_claim.scale;
      row_in.rate  = desc.lr;
    end
  end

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
  logic              state_rd_valid;
  logic              state_rd_pop;
  logic              state_rd_fire;
  logic  [ HazW-1:0] state_rd_entry;
  logic  [AddrW-1:0] state_rd_addr;
  logic              state_beat;
  logic              sum_req_valid;
  logic              sum_req_ready;
  sreq_t             sum_req;
  logic              sum_res_valid;
  sres_t             sum_res;
  logic              pend_pop;
  logic              adagrad_room;
  logic              flush_ready;
  logic              drain_pend;
  logic  [ HazW-1:0] flush_entry;
  logic              wstate_valid;
  logic              wstate_pop;
  logic  [ HazW-1:0] wstate_entry;
  logic  [AddrW-1:0] wstate_addr;
  logic  [  FpW-1:0] wstate_value;
  logic              adagrad_busy;
  logic  [  FpW-1:0] state_word;

  // State words are four-byte aligned, so the word is picked by offset / 4
  assign state_word = beat_data_i[{beat_i.offset[5:2], 5'b00000}+:FpW];

  cur_update_ctl_adagrad #(
      .Depth(Depth)
  ) u_adagrad (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .halt_i            (halt_q),
      .weighted_i        (weighted),
      .job_i             (job),
      .lr_i              (desc.lr),
      .eps_i             (desc.eps),
      .dim_i             (desc.dim),
      .new_valid_i       (new_valid),
      .new_handle_i      (new_handle),
      .issue_valid_i     (issue_valid && adagrad),
      .issue_room_o      (adagrad_room),
      .issue_entry_i     (issue_entry),
      .issue_handle_i    (issue_claim.handle),
      .issue_slot_i      (issue_claim.slot),
      .issue_scale_i     (issue_claim.scale),
      .row_addr_i        (row_addr_q),
      .state_addr_i      (state_addr_q),
      .state_rd_valid_o  (state_rd_valid),
      .state_rd_pop_i    (state_rd_pop),
      .state_rd_fire_i   (state_rd_fire),
      .state_rd_entry_o  (state_rd_entry),
      .state_rd_addr_o   (state_rd_addr),
      .state_beat_i      (state_beat),
      .state_beat_value_i(state_word),
      .state_beat_err_i  (beat_i.status == StatusReadError),
      .sum_req_valid_o   (sum_req_valid),
      .sum_req_ready_i   (sum_req_ready),
      .sum_req_o         (sum_req),
      .sum_res_valid_i   (sum_res_valid),
      .sum_res_i         (sum_res),
      .pend_pop_o        (pend_pop),
      .flush_ready_o     (flush_ready),
      .flush_i           (drain_pend),
      .flush_entry_o     (flush_entry),
      .rate_valid_o      (rate_valid),
      .rate_entry_o      (rate_entry),
      .rate_row_addr_o   (rate_row_addr),
      .rate_slot_o       (rate_slot),
      .rate_scale_o      (rate_scale),
      .rate_o            (rate),
      .row_pop_i         (adagrad && row_pop),
      .wstate_valid_o    (wstate_valid),
      .wstate_pop_i      (wstate_pop),
      .wstate_entry_o    (wstate_entry),
      .wstate_addr_o     (wstate_addr),
      .wstate_value_o    (wstate_value),
      .busy_o            (adagrad_busy)
  );

  assign issue_pop = adagrad ? pend_pop : row_pop;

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
      .req_valid_i  (sum_req_valid && !halt_q),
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

  assign used_valid  = rdone_valid;
  assign used_handle = owner_handle_q[rdone.entry];

  // Merge gradient, row and state reads
  logic piece;
  logic drain_row;

  cur_update_ctl_read u_read (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .halt_i       (halt_q),
      .job_i        (job),
      .bf16_i       (desc.table_bf16),
      .dim_i        (desc.dim),
      .grad_valid_i (grad_rd_valid),
      .grad_ready_o (grad_rd_ready),
      .grad_i       (grad_rd),
      .row_valid_i  (row_valid),
      .row_pop_o    (row_pop),
      .row_drop_i   (drain_row),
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

  // Rows read and not yet finished by the row path
  logic [RowsW-1:0] rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q <= '0;
    end else begin
      rows_q <= rows_q + RowsW'(ctx_valid) - RowsW'(rdone_valid);
    end
  end

  // Send each beat to its reader
  assign grad_beat_valid = beat_valid_i && (beat_i.slot == UpdRdGrad);
  assign row_beat_valid = beat_valid_i && (beat_i.slot == UpdRdRow);
  assign state_beat = beat_valid_i && (beat_i.slot == UpdRdState);
  assign beat_ready_o    = (beat_i.slot == UpdRdGrad) ? grad_beat_ready :
      ((beat_i.slot == UpdRdRow) ? row_beat_ready : 1'b1);

  // Merge row and state writes
  logic swallow_ready;
  logic drain_swallow;
  logic drop_ready;
  logic drain_wstate;
  logic writes_busy;

  cur_update_ctl_write u_write (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .halt_i          (halt_q),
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
      .swallow_i       (drain_swallow),
      .drop_ready_o    (drop_ready),
      .drop_i          (drain_wstate),
      .wcmd_valid_o    (wcmd_valid_o),
      .wcmd_ready_i    (wcmd_ready_i),
      .wcmd_o          (wcmd_o),
      .wdata_valid_o   (wdata_valid_o),
      .wdata_ready_i   (wdata_ready_i),
      .wdata_o         (wdata_o),
      .busy_o          (writes_busy)
  );

  // Wait for the row and state write responses of every issued update
  logic [Entries-1:0] wait_row_q;
  logic [Entries-1:0] wait_state_q;
  logic [   HazW-1:0] resp_entry;
  logic               resp_state;
  logic               resp_release;
  logic               drain_any;
  logic               drain_release;
  logic [   HazW-1:0] drain_entry;
  logic               drain_clear_row;
  logic               drain_clear_state;

  assign resp_entry = wresp_i.tag[HazW-1:0];
  assign resp_state = (wresp_i.tag[WrTagW-1:HazW] == WrTagState);
  assign resp_release = wresp_valid_i &&
      (resp_state ? !wait_row_q[resp_entry] : !wait_state_q[resp_entry]);

  // After a halt, retire one waiting item a cycle in a cycle without a write response, so that
  // at most one entry is released a cycle
  always_comb begin
    drain_swallow = 1'b0;
    drain_wstate  = 1'b0;
    drain_row     = 1'b0;
    drain_pend    = 1'b0;
    drain_claim   = 1'b0;
    drain_any     = halt_q && !wresp_valid_i;
    if (drain_any) begin
      if (swallow_ready) drain_swallow = 1'b1;
      else if (drop_ready) drain_wstate = 1'b1;
      else if (row_valid && !piece) drain_row = 1'b1;
      else if (flush_ready) drain_pend = 1'b1;
      else drain_claim = 1'b1;
    end
  end

  always_comb begin
    drain_entry       = claim_entry;
    drain_clear_row   = 1'b0;
    drain_clear_state = 1'b0;
    if (drain_swallow) begin
      drain_entry     = row_wcmd.tag[HazW-1:0];
      drain_clear_row = 1'b1;
    end else if (drain_wstate) begin
      drain_entry       = wstate_entry;
      drain_clear_state = 1'b1;
    end else if (drain_row) begin
      drain_entry     = row_head.entry;
      drain_clear_row = 1'b1;
    end else if (drain_pend) begin
      drain_entry       = flush_entry;
      drain_clear_row   = 1'b1;
      drain_clear_state = 1'b1;
    end
  end

  assign drain_release = claim_drop ||
      ((drain_clear_row || drain_clear_state) &&
       (drain_clear_row || !wait_row_q[drain_entry]) &&
       (drain_clear_state || !wait_state_q[drain_entry]));

  assign freed = resp_release || drain_release;
  assign freed_entry = resp_release ? resp_entry : drain_entry;

  // Register the release to keep the response lookup out of the table's own critical path. The
  // entry stays busy for one more cycle, which only delays its next update.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid <= 1'b0;
      release_entry <= '0;
    end else begin
      release_valid <= freed;
      release_entry <= freed_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_row_q   <= '0;
      wait_state_q <= '0;
    end else begin
      if (issue_valid) begin
        wait_row_q[issue_entry]   <= 1'b1;
        wait_state_q[issue_entry] <= adagrad;
      end
      if (wresp_valid_i && !resp_state) begin
        wait_row_q[resp_entry] <= 1'b0;
      end
      if (wresp_valid_i && resp_state) begin
        wait_state_q[resp_entry] <= 1'b0;
      end
      if (drain_clear_row) begin
        wait_row_q[drain_entry] <= 1'b0;
      end
      if (drain_clear_state) begin
        wait_state_q[drain_entry] <= 1'b0;
      end
    end
  end

  // Register errors found after the front
  logic event_state_q;
  logic event_row_q;
  logic event_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_state_q <= 1'b0;
      event_row_q   <= 1'b0;
      event_write_q <= 1'b0;
    end else begin
      event_state_q <= state_beat && (beat_i.status == StatusReadError);
      event_row_q   <= rdone_valid && rdone.err;
      event_write_q <= wresp_valid_i && wresp_i.err;
    end
  end

  // Keep the batch position of each entry in one RAM per error source, since all three can fail
  // in one cycle. Each is read in the cycle that the event is registered, so the position is
  // out with the event.
  localparam int unsigned Sources = 3;

  typedef struct packed {
    logic [BagW-1:0] bag;
    logic [31:0]     pos;
  } owner_t;

  owner_t                         owner_in;
  logic   [Sources-1:0]           owner_read;
  logic   [Sources-1:0][HazW-1:0] owner_read_entry;
  owner_t [Sources-1:0]           owner;

  assign owner_in.bag        = claim.bag;
  assign owner_in.pos        = claim.pos;
  assign owner_read[0]       = state_beat && (beat_i.status == StatusReadError);
  assign owner_read[1]       = rdone_valid && rdone.err;
  assign owner_read[2]       = wresp_valid_i && wresp_i.err;
  assign owner_read_entry[0] = beat_i.win[HazW-1:0];
  assign owner_read_entry[1] = rdone.entry;
  assign owner_read_entry[2] = resp_entry;

  for (genvar k = 0; k < Sources; k++) begin : g_owner
    cur_ram_1r1w #(
        .Words(Entries),
        .Width($bits(owner_t))
    ) u_owner_ram (
        .clk_i       (clk_i),
        .write_i     (claim_take),
        .write_addr_i(claim_entry),
        .wdata_i     (owner_in),
        .read_i      (owner_read[k]),
        .read_addr_i (owner_read_entry[k]),
        .rdata_o     (owner[k])
    );
  end

  // Keep the earliest failing position in batch order. The owner lookup, the choice among errors
  // and the merge with the kept stop take a cycle each to meet the clock. The halt still follows
  // an error at once, and the job completes only after these stages have emptied.
  localparam int unsigned Events = 4;

  typedef struct packed {
    logic            valid;
    status_e         status;
    logic [BagW-1:0] bag;
    logic [31:0]     pos;
  } failure_t;

  failure_t [Events-1:0] event_failure;
  logic     [Events-1:0] event_valid;
  logic     [Events-1:0] event_halt;
  failure_t [Events-1:0] found_q;
  failure_t [       1:0] pair;
  failure_t              earliest;
  failure_t              earliest_q;
  logic                  stop_take;

  assign event_valid = {event_write_q, event_row_q, event_state_q, front_stop_valid};
  assign event_halt  = {3'b111, front_stop_halt};

  // Look up the owners of the failing entries
  always_comb begin
    event_failure[0] = '{front_stop_valid, front_stop_status, front_stop_bag, front_stop_pos};
    event_failure[1] = '{event_state_q, StatusReadError, owner[0].bag, owner[0].pos};
    event_failure[2] = '{event_row_q, StatusReadError, owner[1].bag, owner[1].pos};
    event_failure[3] = '{event_write_q, StatusWriteError, owner[2].bag, owner[2].pos};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q <= '0;
    end else begin
      found_q <= event_failure;
    end
  end

  // Pick the earliest of each pair, then of both pairs, with the lower event winning a tie
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      pair[p] = found_q[2*p];
      if (found_q[2*p+1].valid && (!found_q[2*p].valid ||
          ({found_q[2*p+1].bag, found_q[2*p+1].pos} < {found_q[2*p].bag, found_q[2*p].pos}))) begin
        pair[p] = found_q[2*p+1];
      end
    end
    earliest = pair[0];
    if (pair[1].valid && (!pair[0].valid ||
        ({pair[1].bag, pair[1].pos} < {pair[0].bag, pair[0].pos}))) begin
      earliest = pair[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      earliest_q <= '0;
    end else begin
      earliest_q <= earliest;
    end
  end

  // Merge with the kept stop, which wins a tie
  assign stop_take = earliest_q.valid &&
      (!stop_q || ({earliest_q.bag, earliest_q.pos} < {stop_bag_q, stop_pos_q}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q        <= 1'b0;
      stop_status_q <= StatusOk;
      stop_bag_q    <= '0;
      stop_pos_q    <= '0;
      halt_q        <= 1'b0;
    end else if (complete) begin
      stop_q <= 1'b0;
      halt_q <= 1'b0;
    end else begin
      if (stop_take) begin
        stop_q        <= 1'b1;
        stop_status_q <= earliest_q.status;
        stop_bag_q    <= earliest_q.bag;
        stop_pos_q    <= earliest_q.pos;
      end
      halt_q <= halt_q || ((event_valid & event_halt) != '0);
    end
  end

  // Complete the job once every read and write has come back
  logic done_valid_q;
  logic use_end;
  logic drained;

  assign drained = end_seen && table_idle && !claim_valid && (pipe_valid_q == '0) && !row_valid &&
      !adagrad_busy && !writes_busy && (rows_q == '0) && !rd_valid_o &&
      (wait_row_q == '0) && (wait_state_q == '0) && !event_state_q && !event_row_q &&
      !event_write_q && !front_stop_valid && !found_q[0].valid && !found_q[1].valid &&
      !found_q[2].valid && !found_q[3].valid && !earliest_q.valid;
  assign finish = drained && !done_valid_q;
  assign complete = finish && quiet;
  assign use_end  = !stop_q || ((end_status != StatusOk) && ({end_bag, 32'd0} < {stop_bag_q, stop_pos_q}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_o       <= '0;
    end else begin
      if (done_valid_q && done_ready_i) begin
        done_valid_q <= 1'b0;
      end
      if (complete) begin
        done_valid_q     <= 1'b1;
        done_o.job       <= job;
        done_o.zeroed    <= zeroed;
        done_o.status    <= use_end ? end_status : stop_status_q;
        done_o.bags      <= use_end ? end_bag : stop_bag_q;
        done_o.error_bag <= use_end ? ((end_status == StatusOk) ? '0 : end_bag) : stop_bag_q;
        done_o.error_pos <= use_end ? '0 : stop_pos_q;
      end
    end
  end

  assign done_valid_o = done_valid_q;

`ifndef SYNTHESIS
  // Handshakes hold while stalled
  a_done_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ));

  a_bwd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bwd_valid_i && !bwd_ready_o |=> bwd_valid_i && $stable(
      bwd_i
  ));

  // At most one read-modify-write per entry
  a_one_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid |-> !wait_row_q[issue_entry] && !wait_state_q[issue_entry]);

  a_resp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wresp_valid_i |-> (resp_state ? wait_state_q[resp_entry] : wait_row_q[resp_entry]));

  // Claims of one entry follow batch order, and an entry is released once per claim
  logic [Entries-1:0]            owned_q;
  logic [Entries-1:0]            seen_q;
  logic [Entries-1:0][BagW+31:0] last_key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      seen_q  <= '0;
    end else begin
      if (freed) begin
        owned_q[freed_entry] <= 1'b0;
      end
      if (claim_take) begin
        owned_q[claim_entry]    <= 1'b1;
        seen_q[claim_entry]     <= !complete;
        last_key_q[claim_entry] <= {claim.bag, claim.pos};
      end
      if (complete) begin
        seen_q <= '0;
      end
    end
  end

  a_claim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      claim_valid && claim_ready |-> !owned_q[claim_entry]);

  a_claim_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      claim_valid && claim_ready && seen_q[claim_entry]
      |-> ({claim.bag, claim.pos} > last_key_q[claim_entry]));

  a_release_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      freed && !claim_drop |-> owned_q[freed_entry]);

  a_release_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(resp_release && drain_release));

  // Nothing new issues after a read or write error
  a_halt_claims :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_q |-> !claim_take);

  a_halt_loads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_q |-> !new_valid);

  // The row queue never overflows, because the credits cover it
  a_rows_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_push |-> row_room);

  // An entry that reports an error is owned, so it is never claimed in the same cycle
  for (genvar k = 0; k < Sources; k++) begin : g_owner_check
    a_owner_not_claimed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        owner_read[k] |-> !(claim_take && (claim_entry == owner_read_entry[k])));
  end

  a_adagrad_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid && adagrad |-> adagrad_room);
`endif

endmodule
