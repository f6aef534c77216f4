// AXI4 write port

module cur_out_axi #(
    parameter cur_pkg::cfg_t Cfg      = cur_pkg::CfgTraining,
    parameter type           wr_req_t = cur_pkg::wr_axi_req_t,
    parameter type           wr_rsp_t = cur_pkg::wr_axi_rsp_t
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  cur_pkg::job_t   [         Cfg.jobs-1:0] job_table_i,
    input  logic                                    obeat_valid_i,
    output logic                                    obeat_ready_o,
    input  cur_pkg::obeat_t                         obeat_i,
    input  logic            [cur_pkg::RowDataW-1:0] obeat_data_i,
    input  logic                                    upd_wcmd_valid_i,
    output logic                                    upd_wcmd_ready_o,
    input  cur_pkg::wcmd_t                          upd_wcmd_i,
    input  logic                                    upd_wdata_valid_i,
    output logic                                    upd_wdata_ready_o,
    input  cur_pkg::wdata_t                         upd_wdata_i,
    output logic                                    upd_wresp_valid_o,
    output cur_pkg::wresp_t                         upd_wresp_o,
    output wr_req_t                                 wr_axi_req_o,
    input  wr_rsp_t                                 wr_axi_rsp_i,
    output logic                                    done_valid_o,
    input  logic                                    done_ready_i,
    output cur_pkg::done_t                          done_o,
    output logic            [        Cfg.ports-1:0] snoop_valid_o,
    input  logic            [        Cfg.ports-1:0] snoop_ready_i,
    output cur_pkg::snoop_t                         snoop_o
);

  import cur_pkg::*;

  localparam int unsigned J = Cfg.jobs;
  localparam int unsigned RowsW = 10;
  localparam int unsigned JobIdxW = $clog2(J);

  // Pooled rows to commands and beats
  logic              fwd_cmd_valid;
  logic              fwd_cmd_ready;
  wcmd_t             fwd_cmd;
  logic   [JobW-1:0] fwd_job;
  logic   [BagW-1:0] fwd_bag;
  logic              fwd_data_valid;
  logic              fwd_data_ready;
  wdata_t            fwd_data;
  logic              token_valid;
  logic              token_ready;
  // Only the completion fields of a token are read
  /* verilator lint_off UNUSEDSIGNAL */
  obeat_t            token;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              row_valid;
  logic   [JobW-1:0] row_job;
  logic   [BagW-1:0] row_bag;
  logic              row_zeroed;

  cur_out_axi_row #(
      .Cfg(Cfg)
  ) u_row (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_table_i  (job_table_i),
      .obeat_valid_i(obeat_valid_i),
      .obeat_ready_o(obeat_ready_o),
      .obeat_i      (obeat_i),
      .obeat_data_i (obeat_data_i),
      .cmd_valid_o  (fwd_cmd_valid),
      .cmd_ready_i  (fwd_cmd_ready),
      .cmd_o        (fwd_cmd),
      .cmd_job_o    (fwd_job),
      .cmd_bag_o    (fwd_bag),
      .data_valid_o (fwd_data_valid),
      .data_ready_i (fwd_data_ready),
      .data_o       (fwd_data),
      .token_valid_o(token_valid),
      .token_ready_i(token_ready),
      .token_o      (token),
      .row_valid_o  (row_valid),
      .row_job_o    (row_job),
      .row_bag_o    (row_bag),
      .row_zeroed_o (row_zeroed)
  );

  // Register the update unit's commands and beats
  logic   upd_cmd_valid;
  logic   upd_cmd_ready;
  wcmd_t  upd_cmd;
  logic   upd_cmd_in_ready;
  logic   upd_data_valid;
  logic   upd_data_ready;
  wdata_t upd_data;
  logic   upd_data_in_ready;

  assign upd_wcmd_ready_o  = upd_cmd_in_ready && rst_ni;
  assign upd_wdata_ready_o = upd_data_in_ready && rst_ni;

  cur_fifo #(
      .data_t(wcmd_t),
      .Depth (2)
  ) u_upd_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (upd_wcmd_valid_i),
      .in_ready_o (upd_cmd_in_ready),
      .in_data_i  (upd_wcmd_i),
      .out_valid_o(upd_cmd_valid),
      .out_ready_i(upd_cmd_ready),
      .out_data_o (upd_cmd),
      /* verilator lint_off PINCONNECTEMPTY */
      // Leave the fill level open because the ready output covers it
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  cur_fifo #(
      .data_t(wdata_t),
      .Depth (2)
  ) u_upd_data_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (upd_wdata_valid_i),
      .in_ready_o (upd_data_in_ready),
      .in_data_i  (upd_wdata_i),
      .out_valid_o(upd_data_valid),
      .out_ready_i(upd_data_ready),
      .out_data_o (upd_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Bursts and responses
  logic [     J-1:0] failed_q;
  logic              drop_valid;
  logic [  JobW-1:0] drop_job;
  logic              cpl_valid;
  logic              cpl_upd;
  logic [  JobW-1:0] cpl_job;
  logic [  BagW-1:0] cpl_bag;
  logic [WrTagW-1:0] cpl_tag;
  logic              cpl_err;

  cur_out_axi_write #(
      .Cfg     (Cfg),
      .wr_req_t(wr_req_t),
      .wr_rsp_t(wr_rsp_t)
  ) u_write (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .failed_i        (failed_q),
      .fwd_cmd_valid_i (fwd_cmd_valid),
      .fwd_cmd_ready_o (fwd_cmd_ready),
      .fwd_cmd_i       (fwd_cmd),
      .fwd_job_i       (fwd_job),
      .fwd_bag_i       (fwd_bag),
      .fwd_data_valid_i(fwd_data_valid),
      .fwd_data_ready_o(fwd_data_ready),
      .fwd_data_i      (fwd_data),
      .upd_cmd_valid_i (upd_cmd_valid),
      .upd_cmd_ready_o (upd_cmd_ready),
      .upd_cmd_i       (upd_cmd),
      .upd_data_valid_i(upd_data_valid),
      .upd_data_ready_o(upd_data_ready),
      .upd_data_i      (upd_data),
      .wr_axi_req_o    (wr_axi_req_o),
      .wr_axi_rsp_i    (wr_axi_rsp_i),
      .drop_valid_o    (drop_valid),
      .drop_job_o      (drop_job),
      .cpl_valid_o     (cpl_valid),
      .cpl_upd_o       (cpl_upd),
      .cpl_job_o       (cpl_job),
      .cpl_bag_o       (cpl_bag),
      .cpl_tag_o       (cpl_tag),
      .cpl_err_o       (cpl_err),
      .snoop_valid_o   (snoop_valid_o),
      .snoop_ready_i   (snoop_ready_i),
      .snoop_o         (snoop_o)
  );

  assign upd_wresp_valid_o = cpl_valid && cpl_upd;
  assign upd_wresp_o       = '{tag: cpl_tag, err: cpl_err};

  // Count the rows of each job not yet answered, and keep its lowest failed bag
  logic [J-1:0][RowsW-1:0] rows_q;
  logic [J-1:0][ BagW-1:0] failed_bag_q;
  logic                    row_done;
  logic                    done_take;

  assign row_done = cpl_valid && !cpl_upd;

  // Keep the first zeroed bag of each job and whether it lies below the lowest failed bag, because
  // the token's zeroed bit covers bags that a write error leaves out. Rows are queued in bag order,
  // so every bag below a failed one is seen before that row's response.
  logic [J-1:0]           zero_seen_q;
  logic [J-1:0][BagW-1:0] zero_bag_q;
  logic [J-1:0]           failed_zeroed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q          <= '0;
      failed_q        <= '0;
      failed_bag_q    <= '0;
      failed_zeroed_q <= '0;
      zero_seen_q     <= '0;
      zero_bag_q      <= '0;
    end else begin
      for (int unsigned job = 0; job < J; job++) begin
        rows_q[job] <= rows_q[job] + RowsW'(row_valid && row_job == JobW'(job))
            - RowsW'(row_done && cpl_job == JobW'(job))
            - RowsW'(drop_valid && drop_job == JobW'(job));

        // Lowest failed bag
        if (row_done && cpl_err && cpl_job == JobW'(job)) begin
          failed_q[job] <= 1'b1;
          if (!failed_q[job] || cpl_bag < failed_bag_q[job]) begin
            failed_bag_q[job]    <= cpl_bag;
            failed_zeroed_q[job] <= zero_seen_q[job] && zero_bag_q[job] < cpl_bag;
          end
        end else if (done_take && token.job == JobW'(job)) begin
          failed_q[job] <= 1'b0;
        end

        // First zeroed bag
        if (row_valid && row_zeroed && row_job == JobW'(job) && !zero_seen_q[job]) begin
          zero_seen_q[job] <= 1'b1;
          zero_bag_q[job]  <= row_bag;
        end else if (done_take && token.job == JobW'(job)) begin
          zero_seen_q[job] <= 1'b0;
        end
      end
    end
  end

  // Complete a job once its token is here and every row is answered
  assign done_take   = token_valid && (rows_q[JobIdxW'(token.job)] == '0) && (!done_valid_o || done_ready_i);
  assign token_ready = done_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
    end else if (done_take) begin
      done_valid_o <= 1'b1;
    end else if (done_ready_i) begin
      done_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_take) begin
      done_o.job <= token.job;
      if (failed_q[JobIdxW'(token.job)]) begin
        done_o.status    <= StatusWriteError;
        done_o.zeroed    <= failed_zeroed_q[JobIdxW'(token.job)];
        done_o.bags      <= failed_bag_q[JobIdxW'(token.job)];
        done_o.error_bag <= failed_bag_q[JobIdxW'(token.job)];
        done_o.error_pos <= '0;
      end else begin
        done_o.status    <= token.status;
        done_o.zeroed    <= token.zeroed;
        done_o.bags      <= token.bags;
        done_o.error_bag <= token.error_bag;
        done_o.error_pos <= token.error_pos;
      end
    end
  end

`ifndef SYNTHESIS
  a_upd_wcmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      upd_wcmd_valid_i && !upd_wcmd_ready_o |=> upd_wcmd_valid_i && $stable(
      upd_wcmd_i
  ));
  a_upd_wdata_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      upd_wdata_valid_i && !upd_wdata_ready_o |=> upd_wdata_valid_i && $stable(
      upd_wdata_i
  ));
  a_done_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ));
  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !obeat_ready_o && !upd_wcmd_ready_o
      && !upd_wdata_ready_o && !wr_axi_req_o.b_ready && !wr_axi_req_o.aw_valid
      && !wr_axi_req_o.w_valid);
  a_no_snoop_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> snoop_valid_o == '0);

  // Check that the zeroed bit covers exactly the bags written
  logic [JobIdxW-1:0] done_index;
  logic               next_zeroed;
  logic [   BagW-1:0] next_bags;

  assign done_index  = JobIdxW'(token.job);
  assign next_zeroed = failed_q[done_index] ? failed_zeroed_q[done_index] : token.zeroed;
  assign next_bags   = failed_q[done_index] ? failed_bag_q[done_index] : token.bags;

  a_zeroed_emitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_take |-> next_zeroed == (zero_seen_q[done_index] && zero_bag_q[done_index] < next_bags));
  a_zeroed_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid && row_zeroed && zero_seen_q[JobIdxW'(row_job)] |-> row_bag > zero_bag_q[
      JobIdxW'(row_job)]);

  for (genvar job = 0; job < J; job++) begin : g_job_checks
    a_rows_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rows_q[job] != '1);
    a_rows_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rows_q[job] == '0 |-> !(row_done && cpl_job == JobW'(job))
        && !(drop_valid && drop_job == JobW'(job)));
  end
`endif

endmodule
