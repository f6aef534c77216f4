// Quad delivery choice for one port

module cur_idx_sched #(
    parameter int unsigned Reducers = 8,
    parameter int unsigned Slots    = 8,
    localparam int unsigned Groups  = Reducers * Slots,
    localparam int unsigned GroupW  = $clog2(Groups)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [Groups-1:0] eligible_i,
    input  logic              advance_i,
    output logic              valid_o,
    output logic [GroupW-1:0] group_o
);

  localparam int unsigned RedW = $clog2(Reducers);
  localparam int unsigned SlotW = $clog2(Slots);

  logic [Reducers-1:0]            reducer_req;
  logic [Reducers-1:0]            reducer_pick;
  logic [    RedW-1:0]            reducer_index;
  logic [Reducers-1:0][SlotW-1:0] slot_index;

  // Rotate over slots within each reducer
  for (genvar r = 0; r < Reducers; r++) begin : g_reducer
    assign reducer_req[r] = |eligible_i[r*Slots+:Slots];

    cur_rr_arb #(
        .N(Slots)
    ) u_slot_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (eligible_i[r*Slots+:Slots]),
        .advance_i(advance_i && reducer_pick[r]),
        /* verilator lint_off PINCONNECTEMPTY */
        .grant_o  (),
        /* verilator lint_on PINCONNECTEMPTY */
        .index_o  (slot_index[r])
    );
  end

  // Rotate over reducers first
  cur_rr_arb #(
      .N(Reducers)
  ) u_reducer_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (reducer_req),
      .advance_i(advance_i),
      .grant_o  (reducer_pick),
      .index_o  (reducer_index)
  );

  assign valid_o = reducer_req != '0;
  assign group_o = {reducer_index, slot_index[reducer_index]};

`ifndef SYNTHESIS
  initial assert ((Slots & (Slots - 1)) == 0);

  a_pick_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> eligible_i[group_o]);
`endif

endmodule
