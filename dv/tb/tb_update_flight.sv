// Update reads in flight

module tb_update_flight #(
    parameter type row_req_t = cur_pkg::row_axi_req_t,
    parameter type row_rsp_t = cur_pkg::row_axi_rsp_t,
    parameter type wr_req_t  = cur_pkg::wr_axi_req_t,
    parameter type wr_rsp_t  = cur_pkg::wr_axi_rsp_t
) (
    input logic     clk_i,
    input logic     rst_ni,
    input row_req_t row_req_i,
    input row_rsp_t row_rsp_i,
    input wr_req_t  wr_req_i,
    input wr_rsp_t  wr_rsp_i
);
  import tb_mem_pkg::*;

  localparam int unsigned IdW = $bits(wr_req_i.aw.id);
  localparam int unsigned BusBytes = $bits(wr_req_i.w.strb);

  typedef struct {
    addr_t first;
    addr_t last;
  } span_t;

  longint reads = 0;
  longint answered = 0;
  longint peak = 0;
  longint watched_reads = 0;

  // Write bursts without their response, and the ranges whose reads must wait for them
  span_t pending[logic [IdW-1:0]];
  span_t watched[$];

  // Read the watched ranges
  initial begin
    string dir;
    int fd;
    span_t span;
    dir = ".";
    void'($value$plusargs("imgdir=%s", dir));
    fd = $fopen({dir, "/hazard.txt"}, "r");
    if (fd != 0) begin
      while ($fscanf(fd, "%h %h", span.first, span.last) == 2) watched.push_back(span);
      $fclose(fd);
      $display("TB: %0d address ranges whose reads wait for earlier writes", watched.size());
    end
  end

  function automatic bit overlaps(span_t a, span_t b);
    return a.first <= b.last && b.first <= a.last;
  endfunction

  // A read of a watched range must not start while a write to the same lines awaits its response
  function automatic void check_read(addr_t addr, int unsigned len);
    span_t read;
    read.first = addr;
    read.last  = addr + addr_t'((len + 1) * BusBytes - 1);
    foreach (watched[i]) begin
      if (!overlaps(read, watched[i])) continue;
      watched_reads++;
      foreach (pending[id]) begin
        if (overlaps(read, pending[id]) && overlaps(pending[id], watched[i]))
          fail($sformatf(
               "row port 0: read at %h starts before the response of write ID %0d at %h",
               addr,
               id,
               pending[id].first
               ));
      end
      break;
    end
  endfunction

  // Count reads issued on port 0 against write responses, so each update counts from its first read
  // to the response of its last write
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads    <= 0;
      answered <= 0;
      pending.delete();
    end else begin
      longint level;
      level = reads - answered;
      if (level > peak) peak = level;
      if (wr_rsp_i.b_valid && wr_req_i.b_ready) begin
        answered <= answered + 1;
        pending.delete(wr_rsp_i.b.id);
      end
      if (row_req_i.ar_valid && row_rsp_i.ar_ready) begin
        reads <= reads + 1;
        check_read(row_req_i.ar.addr, row_req_i.ar.len);
      end
      if (wr_req_i.aw_valid && wr_rsp_i.aw_ready) begin
        span_t span;
        span.first = wr_req_i.aw.addr;
        span.last = wr_req_i.aw.addr + addr_t'((wr_req_i.aw.len + 1) * BusBytes - 1);
        pending[wr_req_i.aw.id] = span;
      end
    end
  end

  final begin
    $display("METRIC rmw_peak %0d", peak);
    if (watched.size() != 0) $display("TB: %0d reads of watched ranges checked", watched_reads);
  end

endmodule

// Bind into the training testbench
`ifdef CUR_TRAIN
bind tb_top tb_update_flight u_update_flight (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .row_req_i(row_req[0]),
    .row_rsp_i(row_rsp[0]),
    .wr_req_i (wr_req),
    .wr_rsp_i (wr_rsp)
);
`endif
