// Same-row release timing probes

module tb_release_probe #(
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

  localparam int unsigned WrIdW = $bits(wr_req_i.aw.id);
  localparam addr_t LineMask = ~(addr_t'(LineBytes) - 1);

  // A job that updates one row twice, with the row read just before the second update's in batch
  // order: the line of that row and the line of the other row
  typedef struct {
    addr_t  row;
    addr_t  previous;
    int     row_reads;
    int     row_writes;
    longint response;
    longint previous_read;
    longint second_read;
  } probe_t;

  probe_t probes     [$];
  int     write_probe[logic [WrIdW-1:0]];
  longint cycle = 0;

  // Read the probe jobs
  initial begin
    string dir;
    int fd;
    probe_t probe;
    dir = ".";
    void'($value$plusargs("imgdir=%s", dir));
    fd = $fopen({dir, "/release.txt"}, "r");
    if (fd != 0) begin
      while ($fscanf(
          fd, "%h %h", probe.row, probe.previous
      ) == 2) begin
        probe.row &= LineMask;
        probe.previous &= LineMask;
        probe.row_reads = 0;
        probe.row_writes = 0;
        probe.response = -1;
        probe.previous_read = -1;
        probe.second_read = -1;
        probes.push_back(probe);
      end
      $fclose(fd);
      $display("TB: %0d same-row release probes", probes.size());
    end
  end

  // Time the first write response of the row, the read of the other row and the row's second read
  always @(posedge clk_i) begin
    if (rst_ni && probes.size() != 0) begin
      cycle++;
      if (row_req_i.ar_valid && row_rsp_i.ar_ready) begin
        foreach (probes[p]) begin
          if ((row_req_i.ar.addr & LineMask) == probes[p].previous && probes[p].previous_read < 0)
            probes[p].previous_read = cycle;
          if ((row_req_i.ar.addr & LineMask) == probes[p].row) begin
            probes[p].row_reads++;
            if (probes[p].row_reads == 2) probes[p].second_read = cycle;
          end
        end
      end
      if (wr_req_i.aw_valid && wr_rsp_i.aw_ready) begin
        foreach (probes[p]) begin
          if ((wr_req_i.aw.addr & LineMask) == probes[p].row) begin
            if (probes[p].row_writes == 0) write_probe[wr_req_i.aw.id] = p;
            probes[p].row_writes++;
          end
        end
      end
      if (wr_rsp_i.b_valid && wr_req_i.b_ready && write_probe.exists(wr_rsp_i.b.id)) begin
        probes[write_probe[wr_rsp_i.b.id]].response = cycle;
        write_probe.delete(wr_rsp_i.b.id);
      end
    end
  end

  // Read before the second update, less the first update's response
  function automatic longint offset_of(int p);
    return probes[p].previous_read - probes[p].response;
  endfunction

  // Read before the second update to the second update's read
  function automatic longint spacing_of(int p);
    return probes[p].second_read - probes[p].previous_read;
  endfunction

  // The lookup does not show at the ports. An index looked up in the cycle that its entry is
  // released is held one cycle, so its row read leaves one cycle later after the row read before
  // it than a free lookup's would. A parked index can also leave one cycle late, so a probe counts
  // only where the probe whose read before came one cycle later took the free path.
  final begin
    if (probes.size() != 0) begin
      longint free_path;
      int reached;
      string offsets;
      free_path = -1;
      reached   = 0;
      offsets   = "";

      // Fail a probe with an event missing
      foreach (probes[p]) begin
        if (probes[p].response < 0 || probes[p].previous_read < 0 || probes[p].second_read < 0)
          fail($sformatf("release probe %0d: an update's read or write response not seen", p));
      end

      // Take the free path as the smallest spacing that probes at two offsets share, because a
      // parked index's spacing shrinks as its offset grows
      foreach (probes[p]) begin
        if (free_path >= 0 && spacing_of(p) >= free_path) continue;
        foreach (probes[q]) begin
          if (spacing_of(q) == spacing_of(p) && offset_of(q) != offset_of(p)) begin
            free_path = spacing_of(p);
            break;
          end
        end
      end

      // Count the probes held in the release cycle
      foreach (probes[p]) begin
        if (free_path < 0 || spacing_of(p) != free_path + 1) continue;
        foreach (probes[q]) begin
          if (offset_of(q) == offset_of(p) + 1 && spacing_of(q) == free_path) begin
            reached++;
            offsets = {offsets, $sformatf(" %0d", offset_of(p))};
            break;
          end
        end
      end

      if (free_path < 0) $display("TB: release probes: no free path seen");
      else
        $display(
            "TB: release probes: free path %0d cycles, held in the release cycle at offsets%s",
            free_path,
            reached != 0 ? offsets : " none"
        );
      $display("METRIC release_in_lookup %0d", reached);
    end
  end

endmodule

// Bind into the training testbench
`ifdef CUR_TRAIN
bind tb_top tb_release_probe u_release_probe (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .row_req_i(row_req[0]),
    .row_rsp_i(row_rsp[0]),
    .wr_req_i (wr_req),
    .wr_rsp_i (wr_rsp)
);
`endif
