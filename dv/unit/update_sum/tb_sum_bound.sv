// Ordered sum replay with a cycle bound

module tb_sum_bound;

  // The replay waits for every result without a limit, so a lost request would hang it. Fail the
  // run instead once it takes more than twice the cycles of a passing run.
  localparam longint CycleLimit = 400_000;

  tb_sum u_replay ();

  initial begin
    wait (u_replay.cycle >= CycleLimit);
    $error("watchdog: %0d cycles, %0d results checked, %0d results waiting", u_replay.cycle,
           u_replay.checked, u_replay.expected.size());
    $finish;
  end

  final $display("sum_bound: %0d cycles", u_replay.cycle);

endmodule
