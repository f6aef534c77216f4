// Update write merge

module cur_update_ctl_write (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 halt_i,
    input  logic                                 row_cmd_valid_i,
    output logic                                 row_cmd_ready_o,
    input  cur_pkg::wcmd_t                       row_cmd_i,
    input  logic                                 row_data_valid_i,
    output logic                                 row_data_ready_o,
    input  cur_pkg::wdata_t                      row_data_i,
    input  logic                                 state_valid_i,
    output logic                                 state_pop_o,
    input  logic            [ cur_pkg::HazW-1:0] state_entry_i,
    input  logic            [cur_pkg::AddrW-1:0] state_addr_i,
    input  logic            [  cur_pkg::FpW-1:0] state_value_i,
    output logic                                 swallow_ready_o,
    input  logic                                 swallow_i,
    output logic                                 drop_ready_o,
    input  logic                                 drop_i,
    output logic                                 wcmd_valid_o,
    input  logic                                 wcmd_ready_i,
    output cur_pkg::wcmd_t                       wcmd_o,
    output logic                                 wdata_valid_o,
    input  logic                                 wdata_ready_i,
    output cur_pkg::wdata_t                      wdata_o,
    output logic                                 busy_o
);

  import cur_pkg::*;
  import cur_update_pkg::*;

  localparam int unsigned BeatBits = 6;
  localparam int unsigned OrderDepth = 4;

  // Owner of the data of each command in flight
  typedef struct packed {
    logic state;
    logic drop;
  } owner_t;

  // Pick a command and hold the choice while it waits
  logic   lock_q;
  logic   lock_state_q;
  logic   prefer_state_q;
  logic   pick_state;
  logic   order_room;
  logic   order_push;
  owner_t order_in;
  logic   order_valid;
  owner_t order_head;
  logic   order_pop;
  logic   cmd_fire;
  logic   swallow;

  assign pick_state = lock_q ? lock_state_q : (state_valid_i && (!row_cmd_valid_i || prefer_state_q));
  assign wcmd_valid_o = order_room && (lock_q || !halt_i) &&
      (pick_state ? state_valid_i : row_cmd_valid_i);
  assign cmd_fire = wcmd_valid_o && wcmd_ready_i;

  always_comb begin
    wcmd_o = row_cmd_i;
    if (pick_state) begin
      wcmd_o.addr  = state_addr_i;
      wcmd_o.bytes = WrBytesW'(4);
      wcmd_o.tag   = {WrTagState, state_entry_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q         <= 1'b0;
      lock_state_q   <= 1'b0;
      prefer_state_q <= 1'b0;
    end else begin
      lock_q       <= wcmd_valid_o && !wcmd_ready_i;
      lock_state_q <= pick_state;
      if (cmd_fire) begin
        prefer_state_q <= !pick_state;
      end
    end
  end

  // After a halt, row commands are taken and dropped with their data, and state writes are
  // dropped, one a cycle when the control grants it
  assign swallow_ready_o = halt_i && !lock_q && row_cmd_valid_i && order_room;
  assign drop_ready_o    = halt_i && !lock_q && state_valid_i;
  assign swallow         = swallow_ready_o && swallow_i;

  assign row_cmd_ready_o = (cmd_fire && !pick_state) || swallow;
  assign state_pop_o     = (cmd_fire && pick_state) || (drop_ready_o && drop_i);
  assign order_push      = cmd_fire || swallow;
  assign order_in.state  = cmd_fire && pick_state;
  assign order_in.drop   = swallow;

  cur_fifo #(
      .data_t(owner_t),
      .Depth (OrderDepth)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (order_push),
      .in_ready_o (order_room),
      .in_data_i  (order_in),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // State data waits for its turn behind earlier row data
  logic                    state_data_valid;
  logic [FpW+BeatBits-1:0] state_data;

  cur_fifo #(
      .data_t(logic [FpW+BeatBits-1:0]),
      .Depth (OrderDepth)
  ) u_state_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_fire && pick_state),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data_i  ({state_value_i, state_addr_i[BeatBits-1:0]}),
      .out_valid_o(state_data_valid),
      .out_ready_i(order_pop && order_head.state),
      .out_data_o (state_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Pass the data of the oldest command
  always_comb begin
    wdata_valid_o    = 1'b0;
    wdata_o          = row_data_i;
    row_data_ready_o = 1'b0;
    order_pop        = 1'b0;
    if (order_valid && order_head.state) begin
      wdata_valid_o = state_data_valid;
      wdata_o.data  = RowDataW'(state_data[FpW+BeatBits-1:BeatBits]) << {state_data[BeatBits-1:0], 3'b000};
      wdata_o.last = 1'b1;
      wdata_o.poison = 1'b0;
      order_pop = state_data_valid && wdata_ready_i;
    end else if (order_valid && !order_head.drop) begin
      wdata_valid_o    = row_data_valid_i;
      row_data_ready_o = wdata_ready_i;
      order_pop        = row_data_valid_i && wdata_ready_i && row_data_i.last;
    end else if (order_valid) begin
      row_data_ready_o = 1'b1;
      order_pop        = row_data_valid_i && row_data_i.last;
    end
  end

  assign busy_o = order_valid || lock_q;

`ifndef SYNTHESIS
  a_wcmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wcmd_valid_o && !wcmd_ready_i |=> wcmd_valid_o && $stable(
      wcmd_o
  ));

  a_wdata_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wdata_valid_o && !wdata_ready_i |=> wdata_valid_o && $stable(
      wdata_o
  ));

  a_state_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wdata_valid_o && order_head.state |-> !wdata_o.poison);

  // A command presented before a halt is still sent, and nothing new after it
  a_halt_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_i && wcmd_valid_o |-> lock_q);
`endif

endmodule
