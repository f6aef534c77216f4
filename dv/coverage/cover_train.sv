// Test plan cover points of the training top

module tb_cover_train
  import cur_pkg::*;
  import cur_update_pkg::*;
#(
    parameter cfg_t Cfg = CfgTraining
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input wr_axi_req_t                wr_axi_req_o,
    input wr_axi_rsp_t                wr_axi_rsp_i,
    input job_t        [Cfg.jobs-1:0] job_table,
    input logic        [Cfg.jobs-1:0] job_abort,
    input logic                       bwd_valid,
    input logic                       bwd_ready,
    input bwd_t                       bwd,
    input logic                       upd_rd_valid,
    input logic                       upd_rd_ready,
    input rd_t                        upd_rd,
    input logic                       upd_beat_valid,
    input logic                       upd_beat_ready,
    input beat_t                      upd_beat,
    input logic                       upd_done_valid,
    input logic                       upd_done_ready,
    input done_t                      upd_done,
    input logic                       done_valid,
    input logic                       done_ready,
    input done_t                      done,
    input logic                       wcmd_valid,
    input logic                       wcmd_ready,
    input wcmd_t                      wcmd,
    input logic                       wresp_valid,
    input wresp_t                     wresp
);

  localparam int unsigned JobIdxW = $clog2(Cfg.jobs);

  logic                 row_cmd;
  logic                 state_cmd;
  logic                 row_resp;
  logic                 state_resp;
  logic  [    JobW-1:0] row_job_q;
  logic  [Cfg.jobs-1:0] bwd_open_q;
  desc_t                row_desc;

  assign row_cmd = wcmd_valid && wcmd_ready && wcmd.tag[WrTagW-1:HazW] == WrTagRow;
  assign state_cmd = wcmd_valid && wcmd_ready && wcmd.tag[WrTagW-1:HazW] == WrTagState;
  assign row_resp = wresp_valid && wresp.tag[WrTagW-1:HazW] == WrTagRow;
  assign state_resp = wresp_valid && wresp.tag[WrTagW-1:HazW] == WrTagState;

  // The update unit finishes every write of a job before the next job reads a row, so a row write
  // belongs to the job of the last row read.
  always @(posedge clk_i) begin
    if (upd_rd_valid && upd_rd_ready && upd_rd.slot == UpdRdRow) row_job_q <= upd_rd.job;
  end
  assign row_desc = job_table[JobIdxW'(row_job_q)].desc;

  // Track backward jobs from their first index to their completion
  always @(posedge clk_i) begin
    if (!rst_ni) bwd_open_q <= '0;
    else begin
      if (bwd_valid && bwd_ready) bwd_open_q[JobIdxW'(bwd.job)] <= 1'b1;
      if (upd_done_valid && upd_done_ready) bwd_open_q[JobIdxW'(upd_done.job)] <= 1'b0;
    end
  end

  // Optimizer and row format of each row write
  covergroup cg_update with function sample (logic adagrad, logic bf16);
    cp_optimizer: coverpoint adagrad {bins sgd = {0}; bins adagrad = {1};}
    cp_row_fmt: coverpoint bf16 {bins fp32 = {0}; bins bf16 = {1};}
    optimizer_x_fmt: cross cp_optimizer, cp_row_fmt;
  endgroup

  cg_update update_cov = new;

  always @(posedge clk_i) begin
    if (rst_ni && row_cmd) update_cov.sample(row_desc.adagrad, row_desc.table_bf16);
  end

  // Row write that crosses a 4 KB page
  c_row_write_across_4k :
  cover property (@(posedge clk_i) rst_ni && row_cmd &&
                  ({1'b0, wcmd.addr[11:0]} + 14'(wcmd.bytes)) > 14'd4096);
  // Adagrad state write
  c_state_write :
  cover property (@(posedge clk_i) rst_ni && state_cmd);
  // Write port stalls
  c_wr_aw_backpressure :
  cover property (@(posedge clk_i) rst_ni && wr_axi_req_o.aw_valid && !wr_axi_rsp_i.aw_ready);
  c_wr_w_backpressure :
  cover property (@(posedge clk_i) rst_ni && wr_axi_req_o.w_valid && !wr_axi_rsp_i.w_ready);

  // Error response on a row write
  c_row_write_error :
  cover property (@(posedge clk_i) rst_ni && row_resp && wresp.err);
  // Error response on a state write
  c_state_write_error :
  cover property (@(posedge clk_i) rst_ni && state_resp && wresp.err);
  // Forward job ended by a pooled-row write error
  c_pooled_row_write_error :
  cover property (@(posedge clk_i) rst_ni && done_valid && done_ready &&
                  done.status == StatusWriteError);

  // Error on a gradient read beat
  c_grad_read_error :
  cover property (@(posedge clk_i) rst_ni && upd_beat_valid && upd_beat_ready &&
                  upd_beat.slot == UpdRdGrad && upd_beat.status == StatusReadError);
  // Error on a state read beat
  c_state_read_error :
  cover property (@(posedge clk_i) rst_ni && upd_beat_valid && upd_beat_ready &&
                  upd_beat.slot == UpdRdState && upd_beat.status == StatusReadError);
  // Software abort of a backward job in flight
  c_backward_sw_abort :
  cover property (@(posedge clk_i) rst_ni && |(job_abort & bwd_open_q));
  // Backward job ended by a write error
  c_backward_write_error_status :
  cover property (@(posedge clk_i) rst_ni && upd_done_valid && upd_done_ready &&
                  upd_done.status == StatusWriteError);

endmodule

// Row-hazard table

module tb_cover_hazard #(
    parameter int unsigned Entries = 256,
    parameter int unsigned Places  = 64,
    parameter int unsigned IndexW  = 32,
    parameter int unsigned EntryW  = 8,
    parameter int unsigned CountW  = 7
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              in_valid_i,
    input logic              in_ready_o,
    input logic [IndexW-1:0] in_index_i,
    input logic              stage_valid_q,
    input logic [EntryW-1:0] stage_entry_q,
    input logic              stage_claim,
    input logic              stage_park,
    input logic [CountW-1:0] used_q,
    input logic              release_valid_i,
    input logic [EntryW-1:0] release_entry_i
);

  typedef struct {
    int unsigned entry;
    longint unsigned index;
  } parked_t;

  // Shadow of the table: the index that holds each entry and the parked indices in order. A
  // released entry passes to the oldest index parked on it.
  longint unsigned stage_index;
  longint unsigned owner            [Entries];
  parked_t         parked           [      $];
  logic            same_row_parked;
  logic            other_row_parked;

  always_comb begin
    same_row_parked  = 1'b0;
    other_row_parked = 1'b0;
    foreach (parked[k]) begin
      if (parked[k].entry == release_entry_i) begin
        if (parked[k].index == owner[release_entry_i]) same_row_parked = 1'b1;
        else other_row_parked = 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) parked.delete();
    else begin
      if (release_valid_i) begin
        foreach (parked[k]) begin
          if (parked[k].entry == release_entry_i) begin
            owner[release_entry_i] = parked[k].index;
            parked.delete(k);
            break;
          end
        end
      end
      if (stage_claim) owner[stage_entry_q] = stage_index;
      if (stage_park) parked.push_back('{entry: stage_entry_q, index: stage_index});
      if (in_valid_i && in_ready_o) stage_index = longint'(in_index_i);
    end
  end

  // An index waits behind a busy entry
  c_parked_index :
  cover property (@(posedge clk_i) rst_ni && stage_park);
  // Every place of the parked store is taken
  c_parked_store_full :
  cover property (@(posedge clk_i) rst_ni && used_q == CountW'(Places));
  // An index waits because the parked store is full
  c_parked_store_full_stall :
  cover property (@(posedge clk_i) rst_ni && stage_valid_q && used_q == CountW'(Places));
  // An entry is released while a later index of the same row is parked on it
  c_release_same_row_parked :
  cover property (@(posedge clk_i) rst_ni && release_valid_i && same_row_parked);
  // An entry is released while an index of another row is parked on it
  c_release_other_row_parked :
  cover property (@(posedge clk_i) rst_ni && release_valid_i && other_row_parked);
  // An entry is released in the cycle that an index looks it up
  c_release_and_lookup :
  cover property (@(posedge clk_i) rst_ni && release_valid_i && stage_valid_q &&
                  stage_entry_q == release_entry_i);

endmodule

bind cur_sls_train tb_cover_train #(
    .Cfg(Cfg)
) u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .wr_axi_req_o  (wr_axi_req_o),
    .wr_axi_rsp_i  (wr_axi_rsp_i),
    .job_table     (job_table),
    .job_abort     (abort),
    .bwd_valid     (bwd_valid),
    .bwd_ready     (bwd_ready),
    .bwd           (bwd),
    .upd_rd_valid  (upd_rd_valid),
    .upd_rd_ready  (upd_rd_ready),
    .upd_rd        (upd_rd),
    .upd_beat_valid(upd_beat_valid),
    .upd_beat_ready(upd_beat_ready),
    .upd_beat      (upd_beat),
    .upd_done_valid(upd_done_valid),
    .upd_done_ready(upd_done_ready),
    .upd_done      (upd_done),
    .done_valid    (done_valid),
    .done_ready    (done_ready),
    .done          (done),
    .wcmd_valid    (wcmd_valid),
    .wcmd_ready    (wcmd_ready),
    .wcmd          (wcmd),
    .wresp_valid   (wresp_valid),
    .wresp         (wresp)
);

bind cur_update_hazard tb_cover_hazard #(
    .Entries(Entries),
    .Places (Places),
    .IndexW (IndexW),
    .EntryW (EntryW),
    .CountW (CountW)
) u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .in_valid_i     (in_valid_i),
    .in_ready_o     (in_ready_o),
    .in_index_i     (in_index_i),
    .stage_valid_q  (stage_valid_q),
    .stage_entry_q  (stage_entry_q),
    .stage_claim    (stage_claim),
    .stage_park     (stage_park),
    .used_q         (used_q),
    .release_valid_i(release_valid_i),
    .release_entry_i(release_entry_i)
);
