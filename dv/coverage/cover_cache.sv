// Test plan cover points of the hot-row cache

module tb_cover_cache
  import cur_pkg::*;
#(
    parameter type axi_req_t = row_axi_req_t,
    parameter type axi_rsp_t = row_axi_rsp_t
) (
    input logic        clk_i,
    input logic        rst_ni,
    input axi_req_t    rob_req_i,
    input cache_ar_t   rob_ar_side_i,
    input axi_rsp_t    rob_rsp_o,
    input axi_req_t    mem_req_o,
    input axi_rsp_t    mem_rsp_i,
    input cache_ctrl_t ctrl_i,
    input cache_cmd_t  cmd_i,
    input cache_cnt_t  cnt_o,
    input logic        snoop_valid_i,
    input logic        snoop_ready_o,
    input snoop_t      snoop_i
);

  logic rob_ar;
  logic mem_ar;
  logic mem_r;
  logic rob_r;
  logic pinning;
  logic [CacheCntW-1:0] hits_prev;
  logic [CacheCntW-1:0] overflows_prev;
  longint reads_open;

  assign rob_ar = rob_req_i.ar_valid && rob_rsp_o.ar_ready;
  assign mem_ar = mem_req_o.ar_valid && mem_rsp_i.ar_ready;
  assign mem_r = mem_rsp_i.r_valid && mem_req_o.r_ready;
  assign rob_r = rob_rsp_o.r_valid && rob_req_i.r_ready;

  always_comb begin
    pinning = 1'b0;
    for (int w = 0; w < PinWindows; w++) pinning |= ctrl_i.pin[w].enable;
  end

  // Reads accepted from the reorder buffer and not yet answered in full
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hits_prev      <= '0;
      overflows_prev <= '0;
      reads_open     <= 0;
    end else begin
      hits_prev      <= cnt_o.hits;
      overflows_prev <= cnt_o.pin_overflows;
      reads_open     <= reads_open + longint'(rob_ar) - longint'(rob_r && rob_rsp_o.r.last);
    end
  end

  // Lookups and hits
  c_lookup_burst :
  cover property (@(posedge clk_i) rst_ni && rob_ar && ctrl_i.enable && rob_ar_side_i.lookup &&
                  rob_req_i.ar.len != 0);
  c_lookup_no_alloc :
  cover property (@(posedge clk_i) rst_ni && rob_ar && ctrl_i.enable && rob_ar_side_i.lookup &&
                  !rob_ar_side_i.alloc);
  c_bypass_gradient :
  cover property (@(posedge clk_i) rst_ni && rob_ar && ctrl_i.enable && !rob_ar_side_i.lookup);
  c_hit_beat :
  cover property (@(posedge clk_i) rst_ni && cnt_o.hits != hits_prev);
  c_hit_beside_memory_beat :
  cover property (@(posedge clk_i) rst_ni && cnt_o.hits != hits_prev && mem_rsp_i.r_valid &&
                  !mem_req_o.r_ready);
  c_memory_beat_held :
  cover property (@(posedge clk_i) rst_ni && mem_rsp_i.r_valid && !mem_req_o.r_ready);
  c_memory_ar_held :
  cover property (@(posedge clk_i) rst_ni && mem_req_o.ar_valid && !mem_rsp_i.ar_ready);
  c_memory_slverr :
  cover property (@(posedge clk_i) rst_ni && mem_r && ctrl_i.enable &&
                  mem_rsp_i.r.resp != AxiRespOkay);

  // Pinning
  c_lookup_with_window :
  cover property (@(posedge clk_i) rst_ni && rob_ar && ctrl_i.enable && pinning);
  c_pin_overflow :
  cover property (@(posedge clk_i) rst_ni && cnt_o.pin_overflows != overflows_prev);

  // Commands and enable in mid-traffic
  c_invalidate_in_traffic :
  cover property (@(posedge clk_i) rst_ni && cmd_i.invalidate && reads_open != 0);
  c_unpin_in_traffic :
  cover property (@(posedge clk_i) rst_ni && cmd_i.unpin && reads_open != 0);
  c_clear :
  cover property (@(posedge clk_i) rst_ni && cmd_i.clear);
  c_disable_in_traffic :
  cover property (@(posedge clk_i) rst_ni && $fell(ctrl_i.enable) && reads_open != 0);

  // Snoops of the write port
  c_snoop :
  cover property (@(posedge clk_i) rst_ni && snoop_valid_i && snoop_ready_o && ctrl_i.enable);
  c_snoop_burst :
  cover property (@(posedge clk_i) rst_ni && snoop_valid_i && snoop_ready_o && snoop_i.len != 0);
  c_snoop_in_traffic :
  cover property (@(posedge clk_i) rst_ni && snoop_valid_i && snoop_ready_o && reads_open != 0 &&
                  ctrl_i.enable);

endmodule

bind cur_cache tb_cover_cache #(
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
) u_cover_cache (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rob_req_i    (rob_req_i),
    .rob_ar_side_i(rob_ar_side_i),
    .rob_rsp_o    (rob_rsp_o),
    .mem_req_o    (mem_req_o),
    .mem_rsp_i    (mem_rsp_i),
    .ctrl_i       (ctrl_i),
    .cmd_i        (cmd_i),
    .cnt_o        (cnt_o),
    .snoop_valid_i(snoop_valid_i),
    .snoop_ready_o(snoop_ready_o),
    .snoop_i      (snoop_i)
);
