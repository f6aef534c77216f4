// Update queue watermarks

module tb_update_fill #(
    parameter int unsigned Queues = 10,
    parameter int unsigned Depth  = 128
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [      31:0] credit_i,
    input logic [Queues-1:0] push_i,
    input logic [Queues-1:0] pop_i,
    input logic              claim_i,
    input logic              response_i,
    input logic              halt_i
);
  import tb_mem_pkg::*;

  // Queue 0 is the issue credit count, the rest are counted from their ports
  localparam string Names[Queues] = '{
      "issue_credits",
      "row_items",
      "row_contexts",
      "line_requests",
      "pending",
      "state_reads",
      "sum_requests",
      "state_values",
      "rate_shadow",
      "state_writes"
  };

  longint level     [Queues];
  longint peak      [Queues];
  longint full      [Queues];
  longint with_claim[Queues];
  longint with_reply[Queues];
  longint with_stop [Queues];
  logic   halt_q;

  initial begin
    for (int q = 0; q < Queues; q++) begin
      level[q]      = 0;
      peak[q]       = 0;
      full[q]       = 0;
      with_claim[q] = 0;
      with_reply[q] = 0;
      with_stop[q]  = 0;
    end
  end

  // Count each queue and the events that meet it full
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q <= 1'b0;
      for (int q = 0; q < Queues; q++) level[q] = 0;
    end else begin
      level[0] = credit_i;
      for (int q = 1; q < Queues; q++) level[q] += longint'(push_i[q]) - longint'(pop_i[q]);
      for (int q = 0; q < Queues; q++) begin
        if (level[q] < 0) fail($sformatf("update queue %s: more pops than pushes", Names[q]));
        if (level[q] > peak[q]) peak[q] = level[q];
        if (level[q] >= Depth) begin
          full[q]++;
          if (claim_i) with_claim[q]++;
          if (response_i) with_reply[q]++;
          if (halt_i && !halt_q) with_stop[q]++;
        end
      end
      halt_q <= halt_i;
    end
  end

  final begin
    for (int q = 0; q < Queues; q++) begin
      $display("METRIC fill_%s_peak %0d", Names[q], peak[q]);
      $display("METRIC fill_%s_claim %0d", Names[q], with_claim[q]);
      $display("METRIC fill_%s_response %0d", Names[q], with_reply[q]);
      $display("METRIC fill_%s_stop %0d", Names[q], with_stop[q]);
      $display("TB: update queue %-13s peak %0d of %0d, %0d cycles full", Names[q], peak[q], Depth,
               full[q]);
    end
  end

endmodule

// Bind into the update unit of the training testbench
`ifdef CUR_TRAIN
bind cur_update tb_update_fill u_update_fill (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .credit_i  (32'(u_ctl_job.issue_credit_q)),
    .push_i    ({
      u_adagrad.u_state_writes.push,
      u_adagrad.u_shadow.push,
      u_adagrad.u_state_values.push,
      u_adagrad.u_sum_asks.push,
      u_adagrad.u_state_reads.push,
      u_adagrad.u_pending.push,
      u_row.u_ctl.u_line_queue.push,
      u_row.u_ctl.u_ctx_queue.push,
      u_rows.push,
      1'b0
    }),
    .pop_i     ({
      u_adagrad.u_state_writes.out_valid_o && u_adagrad.u_state_writes.out_ready_i,
      u_adagrad.u_shadow.out_valid_o && u_adagrad.u_shadow.out_ready_i,
      u_adagrad.u_state_values.out_valid_o && u_adagrad.u_state_values.out_ready_i,
      u_adagrad.u_sum_asks.out_valid_o && u_adagrad.u_sum_asks.out_ready_i,
      u_adagrad.u_state_reads.out_valid_o && u_adagrad.u_state_reads.out_ready_i,
      u_adagrad.u_pending.out_valid_o && u_adagrad.u_pending.out_ready_i,
      u_row.u_ctl.u_line_queue.out_valid_o && u_row.u_ctl.u_line_queue.out_ready_i,
      u_row.u_ctl.u_ctx_queue.out_valid_o && u_row.u_ctl.u_ctx_queue.out_ready_i,
      u_rows.out_valid_o && u_rows.out_ready_i,
      1'b0
    }),
    .claim_i   (claim_valid),
    .response_i(beat_valid_i && beat_ready_o),
    .halt_i    (halt)
);
`endif
