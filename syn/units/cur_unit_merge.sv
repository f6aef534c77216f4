// Merge unit of the reduced build

module cur_unit_merge (
    input logic clk_i,
    input logic rst_ni,
    input cur_pkg::job_t [cur_pkg::CfgReduced.jobs-1:0] job_table_i,
    input logic adm_valid_i,
    output logic adm_ready_o,
    input cur_pkg::adm_t adm_i,
    input logic skip_valid_i,
    output logic skip_ready_o,
    input logic [cur_pkg::WinW-1:0] skip_win_i,
    input logic [cur_pkg::CfgReduced.reducers-1:0] drain_valid_i,
    output logic [cur_pkg::CfgReduced.reducers-1:0] drain_ready_o,
    input cur_pkg::drain_t [cur_pkg::CfgReduced.reducers-1:0] drain_i,
    input logic [cur_pkg::CfgReduced.reducers-1:0][cur_pkg::CfgReduced.lanes*cur_pkg::FpW-1:0] drain_data_i,
    output logic win_free_o,
    output logic [15:0] blocks_freed_o,
    output logic pooled_valid_o,
    input logic pooled_ready_i,
    output cur_pkg::pooled_t pooled_o,
    output logic [cur_pkg::CfgReduced.lanes*cur_pkg::FpW-1:0] pooled_data_o
);

  cur_merge #(
      .Cfg(cur_pkg::CfgReduced)
  ) u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_table_i   (job_table_i),
      .adm_valid_i   (adm_valid_i),
      .adm_ready_o   (adm_ready_o),
      .adm_i         (adm_i),
      .skip_valid_i  (skip_valid_i),
      .skip_ready_o  (skip_ready_o),
      .skip_win_i    (skip_win_i),
      .drain_valid_i (drain_valid_i),
      .drain_ready_o (drain_ready_o),
      .drain_i       (drain_i),
      .drain_data_i  (drain_data_i),
      .win_free_o    (win_free_o),
      .blocks_freed_o(blocks_freed_o),
      .pooled_valid_o(pooled_valid_o),
      .pooled_ready_i(pooled_ready_i),
      .pooled_o      (pooled_o),
      .pooled_data_o (pooled_data_o)
  );

endmodule

