// Row arbiter in front of a reducer

module cur_row_arb #(
    parameter int unsigned Inputs = 1
) (
    // A single input is a wire and leaves the clock and reset unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [           Inputs-1:0]                        in_valid_i,
    output logic           [           Inputs-1:0]                        in_ready_o,
    input  cur_pkg::beat_t [           Inputs-1:0]                        in_beat_i,
    input  logic           [           Inputs-1:0][cur_pkg::RowDataW-1:0] in_data_i,
    output logic                                                          out_valid_o,
    input  logic                                                          out_ready_i,
    output cur_pkg::beat_t                                                out_beat_o,
    output logic           [cur_pkg::RowDataW-1:0]                        out_data_o
);

  if (Inputs == 1) begin : g_wire
    assign out_valid_o = in_valid_i[0];
    assign in_ready_o  = out_ready_i;
    assign out_beat_o  = in_beat_i[0];
    assign out_data_o  = in_data_i[0];
  end else begin : g_arb
    localparam int unsigned SelW = $clog2(Inputs);

    logic [SelW-1:0] last_q;
    logic [SelW-1:0] held_q;
    logic            hold_q;
    logic [SelW-1:0] next;
    logic            next_found;
    logic [SelW-1:0] pick;
    logic            transfer;

    // Next valid input after the last granted one
    always_comb begin
      next       = last_q;
      next_found = 1'b0;
      for (int step = 1; step <= Inputs; step++) begin
        if (!next_found && in_valid_i[(32'(last_q)+step)%Inputs]) begin
          next       = SelW'((32'(last_q) + step) % Inputs);
          next_found = 1'b1;
        end
      end
    end

    // Stay on one input through a row and while a beat waits
    assign pick        = hold_q ? held_q : next;
    assign out_valid_o = in_valid_i[pick];
    assign out_beat_o  = in_beat_i[pick];
    assign out_data_o  = in_data_i[pick];
    assign transfer    = out_valid_o && out_ready_i;

    always_comb begin
      in_ready_o       = '0;
      in_ready_o[pick] = out_ready_i;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_q <= SelW'(Inputs - 1);
        held_q <= '0;
        hold_q <= 1'b0;
      end else begin
        held_q <= pick;
        if (transfer) begin
          hold_q <= !out_beat_o.row_last;
          if (out_beat_o.row_last) begin
            last_q <= pick;
          end
        end else begin
          hold_q <= hold_q || out_valid_o;
        end
      end
    end

`ifndef SYNTHESIS
    a_out_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid_o && !out_ready_i |=> out_valid_o && $stable(
        out_beat_o
    ) && $stable(
        out_data_o
    ));

    a_row_whole :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        transfer && !out_beat_o.row_last |=> hold_q && (pick == $past(
        pick
    )));

    a_one_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(in_ready_o));
`endif
  end

endmodule
