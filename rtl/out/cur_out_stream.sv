// AXI4-Stream output port

module cur_out_stream #(
    parameter cur_pkg::cfg_t Cfg        = cur_pkg::CfgDefault,
    parameter type           axis_req_t = cur_pkg::axis_req_t,
    parameter type           axis_rsp_t = cur_pkg::axis_rsp_t
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  cur_pkg::job_t   [         Cfg.jobs-1:0] job_table_i,
    input  logic                                    obeat_valid_i,
    output logic                                    obeat_ready_o,
    input  cur_pkg::obeat_t                         obeat_i,
    input  logic            [cur_pkg::RowDataW-1:0] obeat_data_i,
    output axis_req_t                               axis_req_o,
    input  axis_rsp_t                               axis_rsp_i,
    output logic                                    done_valid_o,
    input  logic                                    done_ready_i,
    output cur_pkg::done_t                          done_o
);

  import cur_pkg::*;

  localparam int unsigned JobIdxW = (Cfg.jobs > 1) ? $clog2(Cfg.jobs) : 1;
  localparam int unsigned JobSlots = 2 ** JobIdxW;

  // Ring of each job, padded to a power of two so that no job number reads past the table
  logic [JobSlots-1:0][RingW-1:0] job_ring;

  always_comb begin
    job_ring = '0;
    for (int j = 0; j < Cfg.jobs; j++) begin
      job_ring[j] = job_table_i[j].ring;
    end
  end

  logic                        tvalid_q;
  logic       [  RowDataW-1:0] tdata_q;
  logic       [RowDataW/8-1:0] tkeep_q;
  logic                        tlast_q;
  axis_user_t                  tuser_q;
  logic                        beat_take;
  logic                        token_take;

  // A job ends only after its last beat has left, and one token waits at a time
  assign beat_take = obeat_valid_i && !obeat_i.job_end && (!tvalid_q || axis_rsp_i.tready);
  assign token_take = obeat_valid_i && obeat_i.job_end && !tvalid_q && !done_valid_o;
  assign obeat_ready_o = obeat_i.job_end ? (!tvalid_q && !done_valid_o) :
      (!tvalid_q || axis_rsp_i.tready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q     <= 1'b0;
      tlast_q      <= 1'b0;
      done_valid_o <= 1'b0;
    end else begin
      if (beat_take) begin
        tvalid_q <= 1'b1;
        tlast_q  <= obeat_i.last;
      end else if (axis_rsp_i.tready) begin
        tvalid_q <= 1'b0;
      end
      if (token_take) begin
        done_valid_o <= 1'b1;
      end else if (done_ready_i) begin
        done_valid_o <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      tdata_q <= obeat_data_i;
      tkeep_q <= obeat_i.keep;
      tuser_q <= '{
          ring: job_ring[JobIdxW'(obeat_i.job)],
          zeroed: obeat_i.zeroed,
          bag: obeat_i.bag
      };
    end
    if (token_take) begin
      done_o <= '{
          job: obeat_i.job,
          status: obeat_i.status,
          zeroed: obeat_i.zeroed,
          bags: obeat_i.bags,
          error_bag: obeat_i.error_bag,
          error_pos: obeat_i.error_pos
      };
    end
  end

  always_comb begin
    axis_req_o        = '0;
    axis_req_o.tvalid = tvalid_q;
    axis_req_o.tdata  = tdata_q;
    axis_req_o.tkeep  = tkeep_q;
    axis_req_o.tlast  = tlast_q;
    axis_req_o.tuser  = tuser_q;
  end

`ifndef SYNTHESIS
  a_obeat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      obeat_valid_i && !obeat_ready_o |=> obeat_valid_i && $stable(
      obeat_i
  ));
  a_axis_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid_q && !axis_rsp_i.tready |=> tvalid_q && $stable(
      tdata_q
  ) && $stable(
      tkeep_q
  ) && $stable(
      tlast_q
  ) && $stable(
      tuser_q
  ));
  a_done_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ));
  a_job_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      obeat_valid_i |-> 32'(obeat_i.job) < Cfg.jobs);
  a_done_after_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_take |-> !tvalid_q);
`endif

endmodule
