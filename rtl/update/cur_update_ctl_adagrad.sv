// Adagrad state and rate

module cur_update_ctl_adagrad #(
    parameter int unsigned Depth = 64
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  halt_i,
    input  logic                                                  weighted_i,
    input  logic                  [            cur_pkg::JobW-1:0] job_i,
    input  logic                  [             cur_pkg::FpW-1:0] lr_i,
    input  logic                  [             cur_pkg::FpW-1:0] eps_i,
    input  logic                  [            cur_pkg::DimW-1:0] dim_i,
    input  logic                                                  new_valid_i,
    input  logic                  [cur_update_pkg::GradSlotW-1:0] new_handle_i,
    input  logic                                                  issue_valid_i,
    output logic                                                  issue_room_o,
    input  logic                  [            cur_pkg::HazW-1:0] issue_entry_i,
    input  logic                  [cur_update_pkg::GradSlotW-1:0] issue_handle_i,
    input  logic                  [cur_update_pkg::GradSlotW-1:0] issue_slot_i,
    input  logic                  [             cur_pkg::FpW-1:0] issue_scale_i,
    input  logic                  [           cur_pkg::AddrW-1:0] row_addr_i,
    input  logic                  [           cur_pkg::AddrW-1:0] state_addr_i,
    output logic                                                  state_rd_valid_o,
    input  logic                                                  state_rd_pop_i,
    input  logic                                                  state_rd_fire_i,
    output logic                  [            cur_pkg::HazW-1:0] state_rd_entry_o,
    output logic                  [           cur_pkg::AddrW-1:0] state_rd_addr_o,
    input  logic                                                  state_beat_i,
    input  logic                  [             cur_pkg::FpW-1:0] state_beat_value_i,
    input  logic                                                  state_beat_err_i,
    output logic                                                  sum_req_valid_o,
    input  logic                                                  sum_req_ready_i,
    output cur_update_pkg::sreq_t                                 sum_req_o,
    input  logic                                                  sum_res_valid_i,
    // The result's entry is not needed, since results come back in request order
    /* verilator lint_off UNUSEDSIGNAL */
    input  cur_update_pkg::sres_t                                 sum_res_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                  pend_pop_o,
    output logic                                                  flush_ready_o,
    input  logic                                                  flush_i,
    output logic                  [            cur_pkg::HazW-1:0] flush_entry_o,
    output logic                                                  rate_valid_o,
    output logic                  [            cur_pkg::HazW-1:0] rate_entry_o,
    output logic                  [           cur_pkg::AddrW-1:0] rate_row_addr_o,
    output logic                  [cur_update_pkg::GradSlotW-1:0] rate_slot_o,
    output logic                  [             cur_pkg::FpW-1:0] rate_scale_o,
    output logic                  [             cur_pkg::FpW-1:0] rate_o,
    input  logic                                                  row_pop_i,
    output logic                                                  wstate_valid_o,
    input  logic                                                  wstate_pop_i,
    output logic                  [            cur_pkg::HazW-1:0] wstate_entry_o,
    output logic                  [           cur_pkg::AddrW-1:0] wstate_addr_o,
    output logic                  [             cur_pkg::FpW-1:0] wstate_value_o,
    output logic                                                  busy_o
);

  import cur_pkg::*;
  import cur_update_pkg::*;

  localparam int unsigned HandleW = GradSlotW;
  localparam int unsigned CreditW = $clog2(Depth + 1);

  // Update waiting for its state word and S
  typedef struct packed {
    logic [HazW-1:0]    entry;
    logic [HandleW-1:0] handle;
    logic [AddrW-1:0]   row_addr;
    logic [AddrW-1:0]   state_addr;
    logic [HandleW-1:0] slot;
    logic [FpW-1:0]     scale;
  } pend_t;

  typedef struct packed {
    logic [HazW-1:0]  entry;
    logic [AddrW-1:0] addr;
  } state_rd_t;

  typedef struct packed {
    logic [HazW-1:0]  entry;
    logic [AddrW-1:0] addr;
    logic [FpW-1:0]   value;
  } state_wr_t;

  typedef struct packed {
    logic [FpW-1:0] value;
    logic           err;
  } state_val_t;

  typedef struct packed {
    sreq_t              req;
    logic [HandleW-1:0] handle;
  } sum_ask_t;

  // S of a bag for sum and mean, or of each position for weighted sum
  logic [GradSlots-1:0]          bag_sum_asked_q;
  logic [GradSlots-1:0]          bag_sum_valid_q;
  logic [GradSlots-1:0][FpW-1:0] bag_sum_q;
  logic                          issue_sum;

  assign issue_sum = weighted_i || !bag_sum_asked_q[issue_handle_i];

  // Queue the update, its state read and its S request
  pend_t     pend_in;
  logic      pend_valid;
  pend_t     pend_head;
  logic      pend_room;
  state_rd_t state_rd_in;
  state_rd_t state_rd_head;
  logic      state_rd_room;
  sum_ask_t  sum_ask_in;
  sum_ask_t  sum_ask_head;
  logic      sum_ask_room;

  assign pend_in.entry        = issue_entry_i;
  assign pend_in.handle       = issue_handle_i;
  assign pend_in.row_addr     = row_addr_i;
  assign pend_in.state_addr   = state_addr_i;
  assign pend_in.slot         = issue_slot_i;
  assign pend_in.scale        = issue_scale_i;

  assign state_rd_in.entry    = issue_entry_i;
  assign state_rd_in.addr     = state_addr_i;

  assign sum_ask_in.req.entry = issue_entry_i;
  assign sum_ask_in.req.job   = job_i;
  assign sum_ask_in.req.slot  = issue_slot_i;
  assign sum_ask_in.req.scale = issue_scale_i;
  assign sum_ask_in.handle    = issue_handle_i;

  assign issue_room_o         = pend_room && state_rd_room && sum_ask_room;

  cur_update_queue #(
      .data_t(pend_t),
      .Depth (Depth)
  ) u_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue_valid_i),
      .in_ready_o (pend_room),
      .in_data_i  (pend_in),
      .out_valid_o(pend_valid),
      .out_ready_i(pend_pop_o),
      .out_data_o (pend_head)
  );

  cur_update_queue #(
      .data_t(state_rd_t),
      .Depth (Depth)
  ) u_state_reads (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue_valid_i),
      .in_ready_o (state_rd_room),
      .in_data_i  (state_rd_in),
      .out_valid_o(state_rd_valid_o),
      .out_ready_i(state_rd_pop_i),
      .out_data_o (state_rd_head)
  );

  assign state_rd_entry_o = state_rd_head.entry;
  assign state_rd_addr_o  = state_rd_head.addr;

  cur_update_queue #(
      .data_t(sum_ask_t),
      .Depth (Depth)
  ) u_sum_asks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue_valid_i && issue_sum),
      .in_ready_o (sum_ask_room),
      .in_data_i  (sum_ask_in),
      .out_valid_o(sum_req_valid_o),
      .out_ready_i(sum_req_valid_o && (halt_i || sum_req_ready_i)),
      .out_data_o (sum_ask_head)
  );

  assign sum_req_o = sum_ask_head.req;

  // Requests taken by the ordered sum, in result order
  logic               sum_order_valid;
  logic [HandleW-1:0] sum_order_head;

  cur_fifo #(
      .data_t(logic [HandleW-1:0]),
      .Depth (Depth)
  ) u_sum_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sum_req_valid_o && sum_req_ready_i && !halt_i),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data_i  (sum_ask_head.handle),
      .out_valid_o(sum_order_valid),
      .out_ready_i(sum_res_valid_i),
      .out_data_o (sum_order_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Keep S per bag, or queue it per position for weighted sum
  logic           psum_valid;
  logic [FpW-1:0] psum_head;
  logic           psum_pop;

  cur_fifo #(
      .data_t(logic [FpW-1:0]),
      .Depth (Depth)
  ) u_position_sums (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sum_res_valid_i && weighted_i),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data_i  (sum_res_i.sum),
      .out_valid_o(psum_valid),
      .out_ready_i(psum_pop),
      .out_data_o (psum_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bag_sum_asked_q <= '0;
      bag_sum_valid_q <= '0;
    end else begin
      if (new_valid_i) begin
        bag_sum_asked_q[new_handle_i] <= 1'b0;
        bag_sum_valid_q[new_handle_i] <= 1'b0;
      end
      if (issue_valid_i && issue_sum && !weighted_i) begin
        bag_sum_asked_q[issue_handle_i] <= 1'b1;
      end
      if (sum_res_valid_i && !weighted_i) begin
        bag_sum_valid_q[sum_order_head] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_res_valid_i && !weighted_i) begin
      bag_sum_q[sum_order_head] <= sum_res_i.sum;
    end
  end

  // Capture state words in read order
  state_val_t               state_val_in;
  logic                     state_val_valid;
  state_val_t               state_val_head;
  logic                     state_val_pop;
  logic       [CreditW-1:0] state_issued_q;

  assign state_val_in.value = state_beat_value_i;
  assign state_val_in.err   = state_beat_err_i;

  cur_update_queue #(
      .data_t(state_val_t),
      .Depth (Depth)
  ) u_state_values (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (state_beat_i),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data_i  (state_val_in),
      .out_valid_o(state_val_valid),
      .out_ready_i(state_val_pop),
      .out_data_o (state_val_head)
  );

  // Start the rate chain once the state word and S are in. The row and state write queues must
  // have room for every operation in the chain, because its output cannot stall.
  logic     [CreditW-1:0] row_credit_q;
  logic     [CreditW-1:0] wstate_credit_q;
  logic                   sum_ready;
  logic     [    FpW-1:0] sum_value;
  logic                   pend_go;
  logic                   pend_flush;
  logic                   shadow_room;
  rate_in_t               rate_in;

  assign sum_ready = weighted_i ? psum_valid : bag_sum_valid_q[pend_head.handle];
  assign sum_value = weighted_i ? psum_head : bag_sum_q[pend_head.handle];
  assign pend_go    = pend_valid && !halt_i && state_val_valid && !state_val_head.err &&
      sum_ready && (row_credit_q < CreditW'(Depth)) && (wstate_credit_q < CreditW'(Depth)) &&
      shadow_room;

  // After a halt an update whose state read never issued leaves at once, and one whose read
  // did issue waits for its beat, so that every read is collected
  assign flush_ready_o = pend_valid && halt_i && ((state_issued_q == '0) || state_val_valid);
  assign pend_flush = flush_ready_o && flush_i;
  assign flush_entry_o = pend_head.entry;
  assign pend_pop_o = pend_go || pend_flush;
  assign state_val_pop = pend_pop_o && (state_issued_q != '0);
  assign psum_pop = (pend_go && weighted_i) || (halt_i && psum_valid);

  assign rate_in.entry = pend_head.entry;
  assign rate_in.sum = sum_value;
  assign rate_in.state = state_val_head.value;
  assign rate_in.lr = lr_i;
  assign rate_in.eps = eps_i;
  assign rate_in.dim = dim_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_issued_q  <= '0;
      row_credit_q    <= '0;
      wstate_credit_q <= '0;
    end else begin
      state_issued_q  <= state_issued_q + CreditW'(state_rd_fire_i) - CreditW'(state_val_pop);
      row_credit_q    <= row_credit_q + CreditW'(pend_go) - CreditW'(row_pop_i);
      wstate_credit_q <= wstate_credit_q + CreditW'(pend_go) - CreditW'(wstate_pop_i);
    end
  end

  rate_out_t rate_out;
  logic      shadow_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  pend_t     shadow_head;
  /* verilator lint_on UNUSEDSIGNAL */

  cur_update_rate u_rate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pend_go),
      .in_i       (rate_in),
      .out_valid_o(rate_valid_o),
      .out_o      (rate_out)
  );

  cur_update_queue #(
      .data_t(pend_t),
      .Depth (Depth)
  ) u_shadow (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pend_go),
      .in_ready_o (shadow_room),
      .in_data_i  (pend_head),
      .out_valid_o(shadow_valid),
      .out_ready_i(rate_valid_o),
      .out_data_o (shadow_head)
  );

  assign rate_entry_o    = rate_out.entry;
  assign rate_row_addr_o = shadow_head.row_addr;
  assign rate_slot_o     = shadow_head.slot;
  assign rate_scale_o    = shadow_head.scale;
  assign rate_o          = rate_out.rate;

  // State writes after the rate chain
  state_wr_t wstate_in;
  state_wr_t wstate_head;
  logic      wstate_room;

  assign wstate_in.entry = rate_out.entry;
  assign wstate_in.addr  = shadow_head.state_addr;
  assign wstate_in.value = rate_out.state;

  cur_update_queue #(
      .data_t(state_wr_t),
      .Depth (Depth)
  ) u_state_writes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rate_valid_o),
      .in_ready_o (wstate_room),
      .in_data_i  (wstate_in),
      .out_valid_o(wstate_valid_o),
      .out_ready_i(wstate_pop_i),
      .out_data_o (wstate_head)
  );

  assign wstate_entry_o = wstate_head.entry;
  assign wstate_addr_o = wstate_head.addr;
  assign wstate_value_o = wstate_head.value;

  assign busy_o = pend_valid || state_rd_valid_o || sum_req_valid_o || sum_order_valid ||
      psum_valid || state_val_valid || shadow_valid || wstate_valid_o ||
      (row_credit_q != '0) || (wstate_credit_q != '0);

`ifndef SYNTHESIS
  // Queues never overflow, because the credits cover them
  a_issue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i |-> issue_room_o);

  a_rate_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rate_valid_o |-> wstate_room && shadow_valid);

  a_rate_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rate_valid_o |-> rate_out.entry == shadow_head.entry);

  a_sum_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_res_valid_i |-> sum_order_valid);
`endif

endmodule
