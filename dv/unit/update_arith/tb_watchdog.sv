// Arithmetic testbench watchdog

module tb_watchdog #(
    parameter int unsigned Cycles = 1_000_000
) (
    input logic clk_i
);

  // Stop a hung run
  initial begin
    repeat (Cycles) @(posedge clk_i);
    $error("watchdog: no end after %0d cycles", Cycles);
    $finish;
  end

endmodule
