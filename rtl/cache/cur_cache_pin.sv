// Hot-row cache pin window compare

module cur_cache_pin #(
    parameter int unsigned LineAddrW = cur_pkg::AddrW - 6
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  cur_pkg::pin_window_t [cur_pkg::PinWindows-1:0] pin_i,
    input  logic                 [          LineAddrW-1:0] line_i,
    output logic                                           in_window_o
);

  import cur_pkg::*;

  localparam int unsigned LowW = 32;
  localparam int unsigned HighW = LineAddrW - LowW;

  // Register the windows twice, the second time with the upper base plus one, so that no compare
  // is wider than 16 bits. A window written now applies two cycles later. The distance from the
  // base is taken modulo 2^58, so a window that runs past the top of the addresses wraps to 0.
  pin_window_t [PinWindows-1:0]            pin_q;
  pin_window_t [PinWindows-1:0]            window_q;
  logic        [PinWindows-1:0][HighW-1:0] high_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_q       <= '0;
      window_q    <= '0;
      high_next_q <= '0;
    end else begin
      pin_q    <= pin_i;
      window_q <= pin_q;
      for (int w = 0; w < PinWindows; w++) begin
        high_next_q[w] <= pin_q[w].base[AddrW-1-:HighW] + 1'b1;
      end
    end
  end

  // Stage A: subtract the lowest 16 bits
  localparam int unsigned PartW = LowW / 2;

  logic [LineAddrW-1:PartW] line_q;
  logic [PinWindows-1:0][PartW:0] low_diff_a_q;

  always_ff @(posedge clk_i) begin
    line_q <= line_i[LineAddrW-1:PartW];
    for (int w = 0; w < PinWindows; w++) begin
      low_diff_a_q[w] <= {1'b0, line_i[PartW-1:0]} - {1'b0, window_q[w].base[6+:PartW]};
    end
  end

  // Stage B: subtract the next 16 bits and compare the high parts
  logic [PinWindows-1:0][  PartW:0] low_diff_b_q;
  logic [PinWindows-1:0][PartW-1:0] low_diff_lsb_q;
  logic [PinWindows-1:0]            high_same_q;
  logic [PinWindows-1:0]            high_next_same_q;

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < PinWindows; w++) begin
      low_diff_b_q[w] <= {1'b0, line_q[LowW-1:PartW]} - {1'b0, window_q[w].base[6+PartW+:PartW]}
          - (PartW + 1)'(low_diff_a_q[w][PartW]);
      low_diff_lsb_q[w] <= low_diff_a_q[w][PartW-1:0];
      high_same_q[w] <= line_q[LineAddrW-1:LowW] == window_q[w].base[AddrW-1-:HighW];
      high_next_same_q[w] <= line_q[LineAddrW-1:LowW] == high_next_q[w];
    end
  end

  // Stage C: check the distance from the base against the line count, in two halves
  always_ff @(posedge clk_i) begin
    in_window_o <= 1'b0;
    for (int w = 0; w < PinWindows; w++) begin
      logic high_ok;
      logic below;
      high_ok = low_diff_b_q[w][PartW] ? high_next_same_q[w] : high_same_q[w];
      below = (low_diff_b_q[w][PartW-1:0] < window_q[w].lines[LowW-1:PartW]) ||
          (low_diff_b_q[w][PartW-1:0] == window_q[w].lines[LowW-1:PartW] &&
           low_diff_lsb_q[w] < window_q[w].lines[PartW-1:0]);
      if (window_q[w].enable && high_ok && below) begin
        in_window_o <= 1'b1;
      end
    end
  end

endmodule
