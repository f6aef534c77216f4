// Row byte realigner

module cur_update_align #(
    parameter bit Reverse = 1'b0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         in_valid_i,
    output logic                         in_ready_o,
    input  logic                         in_first_i,
    input  logic                         in_last_i,
    input  logic [                  5:0] in_offset_i,
    // Only the byte count modulo 64 matters
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [cur_pkg::WrBytesW-1:0] in_bytes_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [cur_pkg::RowDataW-1:0] in_data_i,
    output logic                         out_valid_o,
    input  logic                         out_ready_i,
    output logic                         out_first_o,
    output logic                         out_last_o,
    output logic [cur_pkg::RowDataW-1:0] out_data_o
);

  import cur_pkg::*;

  localparam int unsigned WordBits = RowDataW;
  localparam int unsigned TailW = 7;

  logic [WordBits-1:0] held_q;
  logic [         5:0] offset_q;
  logic                fits_q;
  logic                owe_q;

  // Decide whether the row's last bytes fit in its last word after the shift
  // A row of n bytes that starts at byte o of its first word ends in word floor((o + n - 1) / 64),
  // and its element-aligned copy ends in word floor((n - 1) / 64). The two counts differ exactly
  // when the tail (n mod 64, or 64) does not fit above the offset.
  logic [   TailW-1:0] tail;
  logic                fits_now;
  logic                fits;

  assign tail     = (in_bytes_i[5:0] == '0) ? TailW'(RowBeatBytes) : TailW'(in_bytes_i[5:0]);
  assign fits_now = (TailW'(in_offset_i) + tail) <= TailW'(RowBeatBytes);
  assign fits     = in_first_i ? fits_now : fits_q;

  // Handshake
  logic in_fire;
  logic out_fire;
  logic produce;

  if (!Reverse) begin : g_forward_control
    logic out_first_q;

    // The first word of a row only fills the holding register
    assign produce     = in_valid_i && !in_first_i;
    assign out_valid_o = owe_q || produce;
    assign in_ready_o  = (owe_q || !in_first_i) ? out_ready_i : 1'b1;
    assign out_first_o = out_first_q;
    assign out_last_o  = owe_q || (in_valid_i && in_last_i && !fits);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_first_q <= 1'b0;
      end else if (in_fire && in_first_i) begin
        out_first_q <= 1'b1;
      end else if (out_fire) begin
        out_first_q <= 1'b0;
      end
    end
  end else begin : g_reverse_control
    assign produce     = in_valid_i;
    assign out_valid_o = owe_q || produce;
    assign in_ready_o  = out_ready_i && !owe_q;
    assign out_first_o = !owe_q && in_first_i;
    assign out_last_o  = owe_q || (in_valid_i && in_last_i && fits);
  end

  assign in_fire  = in_valid_i && in_ready_o;
  assign out_fire = out_valid_o && out_ready_i;

  // Shift the word pair by the row offset
  logic [           5:0] shift;
  logic [  WordBits-1:0] upper;
  logic [2*WordBits-1:0] pair;

  assign shift = (Reverse && !owe_q && in_first_i) ? in_offset_i : offset_q;
  assign upper = owe_q ? '0 : in_data_i;
  assign pair  = {upper, held_q};

  if (!Reverse) begin : g_forward_shift
    assign out_data_o = WordBits'(pair >> {shift, 3'b000});
  end else begin : g_reverse_shift
    assign out_data_o = WordBits'((pair << {shift, 3'b000}) >> WordBits);
  end

  // Hold the last word and the row's offset
  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      held_q <= in_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
      fits_q   <= 1'b0;
      owe_q    <= 1'b0;
    end else begin
      if (out_fire) begin
        owe_q <= 1'b0;
      end
      if (in_fire) begin
        if (in_first_i) begin
          offset_q <= in_offset_i;
          fits_q   <= fits_now;
        end
        if (in_last_i) begin
          owe_q <= Reverse ? !fits : fits;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_data_i
  ) && $stable(
      in_first_i
  ) && $stable(
      in_last_i
  ));

  a_flush_before_next_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owe_q && in_valid_i |-> in_first_i);

  a_flush_leaves_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owe_q && in_fire |-> out_fire);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ) && $stable(
      out_last_o
  ));
`endif

endmodule
