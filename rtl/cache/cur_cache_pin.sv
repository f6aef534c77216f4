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
  // is wider than 32 bits. A window written now applies two cycles later.
  pin_window_t [PinWindows-1:0]          pin_q;
  pin_window_t [PinWindows-1:0]          window_q;
  logic        [PinWindows-1:0][HighW:0] high_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_q       <= '0;
      window_q    <= '0;
      high_next_q <= '0;
    end else begin
      pin_q    <= pin_i;
      window_q <= pin_q;
      for (int w = 0; w < PinWindows; w++) begin
        high_next_q[w] <= {1'b0, pin_q[w].base[AddrW-1-:HighW]} + 1'b1;
      end
    end
  end

  // Subtract the low halves and compare the high halves
  logic [PinWindows-1:0][LowW:0] low_diff_q;
  logic [PinWindows-1:0]         high_same_q;
  logic [PinWindows-1:0]         high_next_same_q;

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < PinWindows; w++) begin
      low_diff_q[w]       <= {1'b0, line_i[LowW-1:0]} - {1'b0, window_q[w].base[6+:LowW]};
      high_same_q[w]      <= line_i[LineAddrW-1:LowW] == window_q[w].base[AddrW-1-:HighW];
      high_next_same_q[w] <= {1'b0, line_i[LineAddrW-1:LowW]} == high_next_q[w];
    end
  end

  // Check the distance from the base against the line count
  logic in_window_q;

  always_ff @(posedge clk_i) begin
    in_window_q <= 1'b0;
    for (int w = 0; w < PinWindows; w++) begin
      if (window_q[w].enable && (low_diff_q[w][LowW] ? high_next_same_q[w] : high_same_q[w]) &&
          low_diff_q[w][LowW-1:0] < window_q[w].lines) begin
        in_window_q <= 1'b1;
      end
    end
    in_window_o <= in_window_q;
  end

endmodule
