// Curassow-SLS top testbench

`ifndef CUR_CFG
`ifdef CUR_TRAIN
`define CUR_CFG CfgTraining
`else
`define CUR_CFG CfgDefault
`endif
`endif

module tb_top;
  import cur_pkg::*;
  import tb_mem_pkg::*;

  localparam cfg_t Cfg = cur_pkg::`CUR_CFG;
  localparam int unsigned Ports = Cfg.ports;

  logic clk = 1'b0;
  logic rst_n;
  longint cycle = 0;
  longint max_cycles = 200000;
  longint progress_cycles = 0;

  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  idx_axi_req_t idx_req;
  idx_axi_rsp_t idx_rsp;
  row_axi_req_t [Ports-1:0] row_req;
  row_axi_rsp_t [Ports-1:0] row_rsp;
  axis_req_t axis_req;
  axis_rsp_t axis_rsp;
  logic [Rings-1:0] irq;
  string image_dir = ".";

  always #5 clk = ~clk;

`ifdef CUR_TRAIN
  wr_axi_req_t wr_req;
  wr_axi_rsp_t wr_rsp;

  // Device under test, training variant: the RTL, or a netlist whose ports are flat vectors
`ifdef CUR_GLS_TOP
  `CUR_GLS_TOP dut (
`else
  cur_sls_train #(
      .Cfg(Cfg)
  ) dut (
`endif
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .apb_req_i    (apb_req),
      .apb_rsp_o    (apb_rsp),
      .idx_axi_req_o(idx_req),
      .idx_axi_rsp_i(idx_rsp),
      .row_axi_req_o(row_req),
      .row_axi_rsp_i(row_rsp),
      .wr_axi_req_o (wr_req),
      .wr_axi_rsp_i (wr_rsp),
      .irq_o        (irq)
  );

  // Write memory on the pooled-row and update port; the caches' snoops may hold BREADY low
  tb_axi_wr #(
      .BreadyHigh(Cfg.cache_lines == 0)
  ) wr_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (wr_req),
      .rsp_o (wr_rsp)
  );

  // The stream sink sees no beat and so expects none
  assign axis_req = '0;

  function automatic bit write_in_progress();
    return wr_mem.mid_burst();
  endfunction

  function automatic bit first_write_valid();
    return wr_req.aw_valid;
  endfunction

  function automatic longint write_bursts();
    return wr_mem.aw_count;
  endfunction

  function automatic int unsigned write_peak();
    return wr_mem.peak_outstanding;
  endfunction

  // Pooled-row spans of forward jobs, keyed by the address of their completion record
  typedef struct {
    addr_t record;
    addr_t first;
    addr_t last;
  } span_watch_t;
  span_watch_t span_open  [$];
  span_watch_t span_closed[$];

  function automatic void watch_rows(addr_t record, addr_t first, addr_t last);
    span_open.push_back('{record: record, first: first, last: last});
  endfunction

  function automatic void drop_watches();
    span_open.delete();
  endfunction

  function automatic int unsigned watched_records();
    return span_closed.size();
  endfunction

  function automatic int unsigned open_records();
    return span_open.size();
  endfunction

  // Update rate: response cycles of the write bursts into each watched table
  localparam int unsigned WrIdW = $bits(wr_req.aw.id);
  string rate_name[$];
  addr_t rate_first[$];
  addr_t rate_last[$];
  int unsigned rate_hit[$];
  longint rate_cycle[$];
  addr_t burst_addr[logic [WrIdW-1:0]];

  function automatic void watch_rate(string name, addr_t first, addr_t last);
    rate_name.push_back(name);
    rate_first.push_back(first);
    rate_last.push_back(last);
  endfunction

  always @(posedge clk) begin
    if (rst_n && wr_rsp.b_valid && wr_req.b_ready && burst_addr.exists(wr_rsp.b.id)) begin
      foreach (rate_first[w]) begin
        if (burst_addr[wr_rsp.b.id] >= rate_first[w] && burst_addr[wr_rsp.b.id] <= rate_last[w]) begin
          rate_hit.push_back(w);
          rate_cycle.push_back(cycle);
        end
      end
    end

    // Take the new burst's address after the response, since its ID may be reused in this cycle
    if (rst_n && wr_req.aw_valid && wr_rsp.aw_ready) burst_addr[wr_req.aw.id] = wr_req.aw.addr;
  end

  // Report each table's updates per 10^6 cycles between its 10% and 90% responses
  function automatic void report_rates();
    foreach (rate_name[w]) begin
      longint times[$];
      int unsigned lo;
      int unsigned hi;
      times.delete();
      foreach (rate_hit[i]) if (rate_hit[i] == w) times.push_back(rate_cycle[i]);
      lo = times.size() / 10;
      hi = times.size() - 1 - times.size() / 10;
      if (times.size() < 10 || times[hi] <= times[lo]) begin
        fail($sformatf(
             "rate %s: %0d write responses, too few to measure", rate_name[w], times.size()));
        continue;
      end
      $display("TB: rate %s: %0d writes, responses %0d to %0d between cycles %0d and %0d",
               rate_name[w], times.size(), lo, hi, times[lo], times[hi]);
      $display("METRIC %s %0d", rate_name[w],
               longint'(hi - lo) * 1000000 / (times[hi] - times[lo]));
    end
  endfunction

  // A record may only be written once every write of its job has its response, and the job
  // writes nothing after it
  always @(posedge clk) begin
    if (rst_n && idx_req.aw_valid && idx_rsp.aw_ready) begin
      int found;
      found = -1;
      foreach (span_open[i]) begin
        if (found < 0 && span_open[i].record == idx_req.aw.addr) found = i;
      end
      if (found >= 0) begin
        if (wr_mem.outstanding_in(span_open[found].first, span_open[found].last))
          fail($sformatf(
               "record at %h written while a pooled-row write of its job has no response",
               idx_req.aw.addr
               ));
        span_closed.push_back(span_open[found]);
        span_open.delete(found);
      end
    end
    if (rst_n && wr_req.aw_valid && wr_rsp.aw_ready) begin
      foreach (span_closed[i]) begin
        if (span_closed[i].first <= wr_req.aw.addr + RowBeatBytes * (wr_req.aw.len + 1) - 1 &&
            wr_req.aw.addr <= span_closed[i].last)
          fail($sformatf(
               "write burst at %h after the record of its job at %h",
               wr_req.aw.addr,
               span_closed[i].record
               ));
      end
    end
  end
`else
  // Device under test: the RTL, or a netlist whose ports are flat vectors
`ifdef CUR_GLS_TOP
  `CUR_GLS_TOP dut (
`else
  cur_sls_infer #(
      .Cfg(Cfg)
  ) dut (
`endif
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .apb_req_i    (apb_req),
      .apb_rsp_o    (apb_rsp),
      .idx_axi_req_o(idx_req),
      .idx_axi_rsp_i(idx_rsp),
      .row_axi_req_o(row_req),
      .row_axi_rsp_i(row_rsp),
      .axis_req_o   (axis_req),
      .axis_rsp_i   (axis_rsp),
      .irq_o        (irq)
  );

  function automatic bit write_in_progress();
    fail("no write port in the inference variant");
    return 1'b1;
  endfunction

  function automatic bit first_write_valid();
    return axis_req.tvalid;
  endfunction

  function automatic longint write_bursts();
    return 0;
  endfunction

  function automatic int unsigned write_peak();
    return 0;
  endfunction

  function automatic void watch_rows(addr_t record, addr_t first, addr_t last);
  endfunction

  function automatic void drop_watches();
  endfunction

  function automatic int unsigned watched_records();
    return 0;
  endfunction

  function automatic int unsigned open_records();
    return 0;
  endfunction

  function automatic void watch_rate(string name, addr_t first, addr_t last);
    fail("no write port in the inference variant");
  endfunction

  function automatic void report_rates();
  endfunction
`endif

  // Index, descriptor and completion memory
  logic unused_idx_b_valid;
  tb_axi_mem #(
      .IdW     (IdxIdW),
      .DataW   (IdxDataW),
      .RowPort (1'b0),
      .HasWrite(1'b1),
      .Name    ("index port")
  ) idx_mem (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .ar_valid_i(idx_req.ar_valid),
      .ar_ready_o(idx_rsp.ar_ready),
      .ar_id_i   (idx_req.ar.id),
      .ar_addr_i (idx_req.ar.addr),
      .ar_len_i  (idx_req.ar.len),
      .ar_size_i (idx_req.ar.size),
      .ar_burst_i(idx_req.ar.burst),
      .r_valid_o (idx_rsp.r_valid),
      .r_id_o    (idx_rsp.r.id),
      .r_data_o  (idx_rsp.r.data),
      .r_resp_o  (idx_rsp.r.resp),
      .r_last_o  (idx_rsp.r.last),
      .r_ready_i (idx_req.r_ready),
      .aw_valid_i(idx_req.aw_valid),
      .aw_ready_o(idx_rsp.aw_ready),
      .aw_id_i   (idx_req.aw.id),
      .aw_addr_i (idx_req.aw.addr),
      .aw_len_i  (idx_req.aw.len),
      .aw_size_i (idx_req.aw.size),
      .aw_burst_i(idx_req.aw.burst),
      .w_valid_i (idx_req.w_valid),
      .w_ready_o (idx_rsp.w_ready),
      .w_data_i  (idx_req.w.data),
      .w_strb_i  (idx_req.w.strb),
      .w_last_i  (idx_req.w.last),
      .b_valid_o (idx_rsp.b_valid),
      .b_id_o    (idx_rsp.b.id),
      .b_resp_o  (idx_rsp.b.resp),
      .b_ready_i (idx_req.b_ready)
  );

  // Reads of watched jobs against their records
  tb_job_reads #(
      .IdW      (IdxIdW),
      .BeatBytes(IdxDataW / 8)
  ) job_reads (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .ar_valid_i(idx_req.ar_valid),
      .ar_ready_i(idx_rsp.ar_ready),
      .ar_id_i   (idx_req.ar.id),
      .ar_addr_i (idx_req.ar.addr),
      .ar_len_i  (idx_req.ar.len),
      .r_valid_i (idx_rsp.r_valid),
      .r_ready_i (idx_req.r_ready),
      .r_id_i    (idx_rsp.r.id),
      .r_last_i  (idx_rsp.r.last),
      .aw_valid_i(idx_req.aw_valid),
      .aw_ready_i(idx_rsp.aw_ready),
      .aw_addr_i (idx_req.aw.addr),
      .w_valid_i (idx_req.w_valid),
      .w_ready_i (idx_rsp.w_ready)
  );

  // Row memories, one per port
  for (genvar p = 0; p < Ports; p++) begin : g_row
    logic              unused_aw_ready;
    logic              unused_w_ready;
    logic              unused_b_valid;
    logic [RowIdW-1:0] unused_b_id;
    logic [       1:0] unused_b_resp;
    tb_axi_mem #(
        .IdW     (RowIdW),
        .DataW   (RowDataW),
        .RowPort   (1'b1),
        .HasWrite  (1'b0),
        .Name      ($sformatf("row port %0d", p)),
        .Port      (p),
        .RreadyHigh(Cfg.cache_lines == 0)
    ) row_mem (
        .clk_i     (clk),
        .rst_ni    (rst_n),
        .ar_valid_i(row_req[p].ar_valid),
        .ar_ready_o(row_rsp[p].ar_ready),
        .ar_id_i   (row_req[p].ar.id),
        .ar_addr_i (row_req[p].ar.addr),
        .ar_len_i  (row_req[p].ar.len),
        .ar_size_i (row_req[p].ar.size),
        .ar_burst_i(row_req[p].ar.burst),
        .r_valid_o (row_rsp[p].r_valid),
        .r_id_o    (row_rsp[p].r.id),
        .r_data_o  (row_rsp[p].r.data),
        .r_resp_o  (row_rsp[p].r.resp),
        .r_last_o  (row_rsp[p].r.last),
        .r_ready_i (row_req[p].r_ready),
        .aw_valid_i(1'b0),
        .aw_ready_o(unused_aw_ready),
        .aw_id_i   ('0),
        .aw_addr_i ('0),
        .aw_len_i  ('0),
        .aw_size_i ('0),
        .aw_burst_i('0),
        .w_valid_i (1'b0),
        .w_ready_o (unused_w_ready),
        .w_data_i  ('0),
        .w_strb_i  ('0),
        .w_last_i  (1'b0),
        .b_valid_o (unused_b_valid),
        .b_id_o    (unused_b_id),
        .b_resp_o  (unused_b_resp),
        .b_ready_i (1'b1)
    );
  end

  // Output stream sink
  tb_axis_sink #(
      .DataW(RowDataW),
      .UserW(AxisUserW),
      .Rings(Rings)
  ) sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_i(axis_req.tvalid),
      .tready_o(axis_rsp.tready),
      .tdata_i (axis_req.tdata),
      .tkeep_i (axis_req.tkeep),
      .tlast_i (axis_req.tlast),
      .tuser_i (axis_req.tuser)
  );

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    now = cycle;
    if (cycle > max_cycles) begin
      fail($sformatf("watchdog: no end after %0d cycles", max_cycles));
      $display("TB FAIL: hang");
      $finish;
    end
  end

  // Idle latency: last row beat accepted to the first output beat, or the first AW in training
  longint last_row_beat = -1;
  localparam int unsigned BucketCycles = 256;
  longint row_beats = 0;
  longint first_row_beat = -1;
  int unsigned bucket_beats[$];
  bit latency_armed = 1'b0;
  always @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (rst_n && row_rsp[p].r_valid && row_req[p].r_ready) begin
        if (first_row_beat < 0) first_row_beat = cycle;
        while (bucket_beats.size() <= (cycle - first_row_beat) / BucketCycles)
        bucket_beats.push_back(0);
        bucket_beats[(cycle-first_row_beat)/BucketCycles]++;
        last_row_beat <= cycle;
        row_beats++;
      end
    end
    if (latency_armed && first_write_valid() && rst_n) begin
      $display("METRIC idle_latency %0d", cycle - last_row_beat);
      latency_armed <= 1'b0;
    end
  end

  // Report progress on long runs
  always @(posedge clk) begin
    if (progress_cycles > 0 && cycle > 0 && cycle % progress_cycles == 0)
      $display("TB: cycle %0d, %0d row beats, %0d output beats", cycle, row_beats, sink.received);
  end

  // Index-port beats per bucket from the first index-port beat
  longint first_index_beat = -1;
  int unsigned index_bucket_beats[$];
  always @(posedge clk) begin
    if (rst_n && idx_rsp.r_valid && idx_req.r_ready) begin
      if (first_index_beat < 0) first_index_beat = cycle;
      while (index_bucket_beats.size() <= (cycle - first_index_beat) / BucketCycles)
      index_bucket_beats.push_back(0);
      index_bucket_beats[(cycle-first_index_beat)/BucketCycles]++;
    end
  end

  // Reads, beats and busy span of each row port
  longint port_reads[Ports];
  longint port_beats[Ports];
  longint port_first[Ports];
  longint port_last [Ports];
  longint port_held [Ports];
  initial begin
    for (int p = 0; p < Ports; p++) begin
      port_held[p] = 0;
      port_reads[p] = 0;
      port_beats[p] = 0;
      port_first[p] = -1;
      port_last[p]  = -1;
    end
  end
  always @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (rst_n && row_req[p].ar_valid && row_rsp[p].ar_ready) port_reads[p]++;
      if (rst_n && row_rsp[p].r_valid && !row_req[p].r_ready) port_held[p]++;
      if (rst_n && row_rsp[p].r_valid && row_req[p].r_ready) begin
        if (port_first[p] < 0) port_first[p] = cycle;
        port_last[p] = cycle;
        port_beats[p]++;
      end
    end
  end

  // Count descriptor reads and completion writes, for reset timing
  longint desc_reads = 0;
  longint cpl_writes = 0;
  longint desc_mark = 0;
  longint cpl_mark = 0;
  always @(posedge clk) begin
    if (rst_n && idx_req.ar_valid && idx_rsp.ar_ready && idx_req.ar.id == '0) desc_reads++;
    if (rst_n && idx_req.aw_valid && idx_rsp.aw_ready) cpl_writes++;
  end

  // Fields of the last record checked with CPLABORT
  logic [31:0] abort_bags = '0;

  // Beats a cycle and port over the middle 80% of a traffic log, times a scale
  function automatic int unsigned middle_rate(const ref int unsigned buckets[$], input longint scale,
                                              input longint ports);
    longint sum;
    int unsigned lo;
    int unsigned hi;
    sum = 0;
    lo  = buckets.size() / 10;
    hi  = buckets.size() - buckets.size() / 10;
    if (hi <= lo) return 0;
    for (int unsigned k = lo; k < hi; k++) sum += buckets[k];
    return int'(sum * scale / (ports * BucketCycles * (hi - lo)));
  endfunction

  // Read-port beat slots in use, and row-port beats per 1,000 cycles
  function automatic int unsigned beat_slot_percent();
    return middle_rate(bucket_beats, 100, Ports);
  endfunction

  function automatic int unsigned beat_rate_milli();
    return middle_rate(bucket_beats, 1000, 1);
  endfunction

  // Index-port beat slots in use
  function automatic int unsigned index_slot_percent();
    return middle_rate(index_bucket_beats, 100, 1);
  endfunction

  // Hot-row cache: counters and the read log since the last CMARK
  localparam logic [11:0] CacheCmd = 12'h024;
  localparam logic [11:0] CacheCounters = 12'h080;
  longint mark_served[LogPorts];
  int unsigned mark_log = 0;
  int unsigned mark_read = 0;
  int unsigned phase_log = 0;
  longint elapsed[string];

  // Check memory beats = row-read beats - hit beats, and lookups if given, over all ports
  task automatic cache_identity(string name, longint total, longint lookups, bit check_lookups,
                                bit per_port);
    logic [31:0] value;
    logic err;
    longint mem_beats;
    longint hits;
    longint looked;
    longint overflows;
    mem_beats = 0;
    hits = 0;
    looked = 0;
    overflows = 0;
    for (int unsigned p = 0; p < LogPorts; p++) begin
      longint port_hits;
      longint port_lookups;
      apb_read(CacheCounters + 12'(16 * p) + 12'h4, value, err);
      port_hits = value;
      if (err) fail($sformatf("cache counters of port %0d: PSLVERR", p));
      apb_read(CacheCounters + 12'(16 * p), value, err);
      port_lookups = value;
      if (err) fail($sformatf("cache counters of port %0d: PSLVERR", p));
      apb_read(CacheCounters + 12'(16 * p) + 12'h8, value, err);
      if (err) fail($sformatf("cache counters of port %0d: PSLVERR", p));
      if ((p >= Ports || Cfg.cache_lines == 0) && (port_hits != 0 || port_lookups != 0 || value != 0))
        fail($sformatf(
             "cache counters of port %0d: %0d lookups, %0d hits, %0d overflows on a port without cache",
             p, port_lookups, port_hits, value));
      $display("TB: cache %s: port %0d, %0d memory beats, %0d lookups, %0d hits, %0d pin overflows",
               name, p, served[p] - mark_served[p], port_lookups, port_hits, value);

      // Every read looked up: the port's lookups are its row-read beats
      if (per_port && served[p] - mark_served[p] != port_lookups - port_hits)
        fail($sformatf(
             "cache %s: port %0d, %0d memory beats, expected %0d lookups - %0d hits",
             name, p, served[p] - mark_served[p], port_lookups, port_hits));
      mem_beats += served[p] - mark_served[p];
      hits += port_hits;
      looked += port_lookups;
      overflows += value;
    end
    if (mem_beats != total - hits)
      fail($sformatf(
           "cache %s: %0d memory beats, expected %0d row-read beats - %0d hits = %0d",
           name, mem_beats, total, hits, total - hits));
    if (check_lookups && looked != lookups)
      fail($sformatf("cache %s: %0d lines looked up, expected %0d", name, looked, lookups));
    $display("METRIC %s_hits %0d", name, hits);
    $display("METRIC %s_memory_beats %0d", name, mem_beats);
    $display("METRIC %s_lookups %0d", name, looked);
    $display("METRIC %s_pin_overflows %0d", name, overflows);
    $display("METRIC %s_hit_permille %0d", name, total == 0 ? 0 : hits * 1000 / total);
  endtask

  // Memory reads of the lines [first, last] since the mark, at most limit a line
  function automatic void cache_lines_read(addr_t first, addr_t last, longint limit, string name);
    int unsigned count[addr_t];
    longint total;
    total = 0;
    for (int unsigned k = mark_log; k < served_line.size(); k++) begin
      addr_t line;
      line = served_line[k];
      if (line < first || line > last) continue;
      total++;
      if (!count.exists(line)) count[line] = 0;
      count[line]++;
      if (count[line] == limit + 1)
        fail($sformatf(
             "cache %s: line %h read from memory on port %0d at cycle %0d, %0d reads allowed",
             name, line, served_port[k], served_cycle[k], limit));
    end
    $display("TB: cache %s: %0d memory beats of %0d lines in %h to %h", name, total, count.size(),
             first, last);
    $display("METRIC %s_window_beats %0d", name, total);
  endfunction

  // Lines of [first, last] that a port read in the phase before the mark must not be read again
  // by that port after it
  function automatic void cache_pinned(addr_t first, addr_t last, string name);
    bit warm[int unsigned][addr_t];
    longint pairs;
    longint again;
    pairs = 0;
    again = 0;
    for (int unsigned k = phase_log; k < mark_log; k++) begin
      if (served_line[k] < first || served_line[k] > last) continue;
      if (!warm[served_port[k]].exists(served_line[k])) pairs++;
      warm[served_port[k]][served_line[k]] = 1'b1;
    end
    for (int unsigned k = mark_log; k < served_line.size(); k++) begin
      if (!warm.exists(served_port[k]) || !warm[served_port[k]].exists(served_line[k])) continue;
      again++;
      if (again == 1)
        fail($sformatf(
             "cache %s: pinned line %h read again from memory on port %0d at cycle %0d",
             name, served_line[k], served_port[k], served_cycle[k]));
    end
    $display("TB: cache %s: %0d lines of ports pinned before the mark, %0d memory beats of them after",
             name, pairs, again);
    $display("METRIC %s_pinned_pairs %0d", name, pairs);
    $display("METRIC %s_pinned_reads %0d", name, again);
  endfunction

  // A read after the mark whose every line its port read in the phase before the mark must not
  // reach memory, because a miss allocates each absent line and nothing here replaces one
  function automatic void cache_held_reads(addr_t first, addr_t last, string name);
    bit warm[int unsigned][addr_t];
    longint reads;
    longint held;
    reads = 0;
    held  = 0;
    for (int unsigned k = phase_log; k < mark_log; k++) begin
      if (served_line[k] < first || served_line[k] > last) continue;
      warm[served_port[k]][served_line[k]] = 1'b1;
    end
    for (int unsigned k = mark_read; k < ar_line.size(); k++) begin
      bit all_warm;
      if (ar_line[k] < first || ar_line[k] > last) continue;
      reads++;
      all_warm = warm.exists(ar_port[k]);
      for (int unsigned j = 0; j < ar_lines[k] && all_warm; j++) begin
        addr_t line;
        line = ar_line[k] + addr_t'(LineBytes * j);
        all_warm = line <= last && warm[ar_port[k]].exists(line);
      end
      if (!all_warm) continue;
      held++;
      if (held == 1)
        fail($sformatf(
             "cache %s: read of %0d lines from %h on port %0d reached memory at cycle %0d, all read by the port before the mark",
             name, ar_lines[k], ar_line[k], ar_port[k], ar_cycle[k]));
    end
    $display("TB: cache %s: %0d memory reads in %h to %h after the mark, %0d of lines all held",
             name, reads, first, last, held);
    $display("METRIC %s_memory_reads %0d", name, reads);
    $display("METRIC %s_held_reads %0d", name, held);
  endfunction

  // Hits of all ports since the counters were cleared, within [low, high]
  task automatic cache_hits(string name, longint low, longint high);
    logic [31:0] value;
    logic err;
    longint hits;
    hits = 0;
    for (int unsigned p = 0; p < LogPorts; p++) begin
      apb_read(CacheCounters + 12'(16 * p) + 12'h4, value, err);
      if (err) fail($sformatf("cache counters of port %0d: PSLVERR", p));
      hits += value;
    end
    if (hits < low || hits > high)
      fail($sformatf("cache %s: %0d hits, expected %0d to %0d", name, hits, low, high));
    else $display("TB: cache %s: %0d hits, expected %0d to %0d", name, hits, low, high);
  endtask

  // APB4 master

  // Drive the request with blocking writes one time unit after a clock edge. Verilator lost one
  // of two nonblocking writes made in one time step (end of a transfer, start of the next).
  task automatic apb_xfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output logic err);
    #1;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = write;
    apb_req.paddr = addr;
    apb_req.pwdata = wdata;
    apb_req.pstrb = '1;
    apb_req.pprot = '0;
    @(posedge clk);
    #1 apb_req.penable = 1'b1;
    forever begin
      @(negedge clk);
      if (apb_rsp.pready) begin
        rdata = apb_rsp.prdata;
        err   = apb_rsp.pslverr;
        break;
      end
      @(posedge clk);
    end
    @(posedge clk);
    #1;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    apb_xfer(1'b1, addr, data, rdata, err);
    if (err) fail($sformatf("APB write %h: PSLVERR", addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic err);
    apb_xfer(1'b0, addr, '0, data, err);
  endtask

  // Compare 16 bytes of memory
  function automatic void mem_check(addr_t addr, logic [127:0] expected);
    logic [127:0] got;
    for (int unsigned j = 0; j < 16; j++) got[8*j+:8] = read_byte(addr + j);
    if (got !== expected) fail($sformatf("memory %h: expected %h, found %h", addr, expected, got));
  endfunction

  // Masked check, for fields that the specification leaves to a set of values
  function automatic void mem_check_masked(addr_t addr, logic [127:0] expected, logic [127:0] mask);
    logic [127:0] got;
    for (int unsigned j = 0; j < 16; j++) got[8*j+:8] = read_byte(addr + j);
    if ((got & mask) !== (expected & mask))
      fail($sformatf("memory %h: expected %h under mask %h, found %h", addr, expected, mask, got));
  endfunction

  // Record of a job that software aborted: its status and the bags the stream delivered
  function automatic void check_abort_record(addr_t addr, int unsigned ring, int unsigned job,
                                             int unsigned bag_count, logic [15:0] desc_index,
                                             bit require_abort);
    logic [127:0] rec;
    logic [  7:0] status;
    logic [ 31:0] emitted;
    logic [ 31:0] error_bag;
    logic [ 31:0] error_pos;
    for (int unsigned j = 0; j < 16; j++) rec[8*j+:8] = read_byte(addr + j);
    status = rec[7:0];
    emitted = rec[63:32];
    error_bag = rec[95:64];
    error_pos = rec[127:96];
    $display("TB: ring %0d job %0d record status %h, %0d of %0d bags emitted", ring, job, status,
             emitted, bag_count);
    if (rec[31:16] != desc_index || rec[15:8] != 8'h00)
      fail($sformatf("record %h: descriptor index or flags wrong in %h", addr, rec));
    if (status == 8'h06) begin
      if (emitted >= bag_count || error_bag != emitted || error_pos != 0)
        fail($sformatf("record %h: abort record %h inconsistent for %0d bags", addr, rec, bag_count
             ));
    end else if (status == 8'h00 && !require_abort) begin
      if (emitted != bag_count || error_bag != 0 || error_pos != 0)
        fail($sformatf("record %h: OK record %h for %0d bags", addr, rec, bag_count));
    end else begin
      fail($sformatf(
           "record %h: status %h, expected %s", addr, status, require_abort ? "06" : "00 or 06"));
    end
    abort_bags = emitted;
    if (!Cfg.training) sink.end_job(ring, job, emitted);
  endfunction

  // Test program
  initial begin
    string path;
    string line;
    string cmd;
    int fd;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [63:0] d;
    logic [63:0] e;
    logic [127:0] wide;
    logic [31:0] rdata;
    logic err;
    longint mark;
    longint start;
    int unsigned steps;

    // Assert reset with an edge before the first clock edge, so no flop starts unknown
    rst_n   = 1'b1;
    apb_req = '0;

    // Start the reset synchronizer high so that its output falls at the edge below. A random
    // two-state start can leave that output low, and then the flops it clears keep their start
    // values up to the first clock edge, while silicon clears them as soon as the reset is low.
    // A netlist starts from X, where the fall from X clears them, and is left alone.
`ifndef CUR_GLS_TOP
    force dut.u_rst_sync.sync_q = '1;
    #1 release dut.u_rst_sync.sync_q;
    rst_n = 1'b0;
`else
    #1 rst_n = 1'b0;
`endif
    mark  = 0;
    steps = 0;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("progress=%d", progress_cycles));
    void'($value$plusargs("imgdir=%s", image_dir));
    if ($value$plusargs("mem=%s", path)) load(path);
    if (!$value$plusargs("prog=%s", path)) fail("no test program given (+prog=)");
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open test program %s", path));
      $finish;
    end

    // Leave reset
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;

    while ($fgets(
        line, fd
    )) begin
      if ($sscanf(line, "%s", cmd) != 1) continue;
      steps++;
      step = steps;
      case (cmd)
        "W": begin
          void'($sscanf(line, "%s %h %h", cmd, a, b));
          apb_write(a[11:0], b[31:0]);
        end
        "R": begin
          void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
          apb_read(a[11:0], rdata, err);
          if (err || ((rdata ^ b[31:0]) & c[31:0]) != 0)
            fail($sformatf(
                 "APB read %h: expected %h (mask %h), read %h, PSLVERR %b",
                 a[11:0],
                 b[31:0],
                 c[31:0],
                 rdata,
                 err
                 ));
        end
        "RE": begin
          void'($sscanf(line, "%s %h", cmd, a));
          apb_read(a[11:0], rdata, err);
          if (!err || rdata != 0)
            fail($sformatf(
                 "APB read %h: expected PSLVERR and 0, read %h, PSLVERR %b", a[11:0], rdata, err));
        end
        "P": begin
          void'($sscanf(line, "%s %h %h %h %h", cmd, a, b, c, d));
          start = cycle;
          forever begin
            apb_read(a[11:0], rdata, err);
            if (((rdata ^ b[31:0]) & c[31:0]) == 0) break;
            if (cycle - start > longint'(d)) begin
              fail($sformatf(
                   "poll %h: waited %0d cycles for %h, last read %h", a[11:0], d, b[31:0], rdata));
              break;
            end
            repeat (4) @(posedge clk);
          end
        end
        "D": begin
          void'($sscanf(line, "%s %h", cmd, a));
          repeat (a) @(posedge clk);
        end
        "RST": begin
          void'($sscanf(line, "%s %h", cmd, a));
          drop_watches();
          rst_n <= 1'b0;
          repeat (a) @(posedge clk);
          rst_n <= 1'b1;
          $display("TB: reset released at cycle %0d", cycle);
        end
        "M": begin
          void'($sscanf(line, "%s %h %h", cmd, a, wide));
          mem_check(a, wide);
        end
        "MM": begin
          logic [127:0] mask;
          void'($sscanf(line, "%s %h %h %h", cmd, a, wide, mask));
          mem_check_masked(a, wide, mask);
        end
        "MEM": begin
          void'($sscanf(line, "%s %h %h %h %h %h", cmd, a, b, c, d, e));
          lat_min = a;
          lat_max = b;
          ar_gap  = c;
          r_gap   = d;
          w_gap   = e;
        end
        "SLOW": begin
          void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
          slow_lo    = a;
          slow_hi    = b;
          slow_extra = c;
        end
        "ORDER": begin
          void'($sscanf(line, "%s %h", cmd, a));
          read_order = a;
        end
        "MEMKEY": begin
          void'($sscanf(line, "%s %h %h", cmd, a, b));
          keyed_timing = a[0];
          timing_key = b;
          timing_epoch++;
        end
        "RDAR": begin
          void'($sscanf(line, "%s %h", cmd, a));
          read_at_ar = a[0];
        end
        "TREADY": begin
          void'($sscanf(line, "%s %h", cmd, a));
          tready_pct = a;
        end
        "ERR": begin
          void'($sscanf(line, "%s %h %h", cmd, a, b));
          err_lo.push_back(a);
          err_hi.push_back(b);
        end
        "SINK": begin
          void'($sscanf(line, "%s %h", cmd, a));
          sink_seg = a;
        end
        "SINKDONE": begin
          repeat (2) @(posedge clk);
          void'(sink.all_done());
        end
        "MARK": mark = cycle;
        "ELAPSED": begin
          void'($sscanf(line, "%s %s", cmd, path));
          $display("METRIC %s %0d", path, cycle - mark);
          elapsed[path] = cycle - mark;
        end
        "NOMORE": begin
          string other;
          void'($sscanf(line, "%s %s %s", cmd, path, other));
          if (!elapsed.exists(path) || !elapsed.exists(other)) fail("NOMORE: cycles not measured");
          else if (elapsed[path] > elapsed[other])
            fail($sformatf(
                 "%s took %0d cycles, more than the %0d of %s",
                 path, elapsed[path], elapsed[other], other));
        end
        "CMARK": begin
          for (int unsigned p = 0; p < LogPorts; p++) mark_served[p] = served[p];
          phase_log = mark_log;
          mark_log  = served_line.size();
          mark_read = ar_line.size();
        end
        "CPINNED": begin
          void'($sscanf(line, "%s %s %h %h", cmd, path, a, b));
          cache_pinned(a, b, path);
        end
        "CHELD": begin
          void'($sscanf(line, "%s %s %h %h", cmd, path, a, b));
          cache_held_reads(a, b, path);
        end
        "CHITS": begin
          void'($sscanf(line, "%s %s %h %h", cmd, path, a, b));
          cache_hits(path, a, b);
        end
        "CIDENT": begin
          void'($sscanf(line, "%s %s %h %h %h", cmd, path, a, b, c));
          cache_identity(path, a, b, c[0], c[1]);
        end
        "CLINES": begin
          void'($sscanf(line, "%s %s %h %h %h", cmd, path, a, b, c));
          cache_lines_read(a, b, c, path);
        end
        "CREG": begin
          void'($sscanf(line, "%s %s %h", cmd, path, a));
          apb_read(a[11:0], rdata, err);
          if (err) fail($sformatf("APB read %h: PSLVERR", a[11:0]));
          $display("METRIC %s %0d", path, rdata);
        end
        "MWL": begin
          tb_mem_pkg::line_t value;
          void'($sscanf(line, "%s %h %h", cmd, a, value));
          write_line(a, value);
        end
        "LATARM": latency_armed = 1'b1;
        "IRQ": begin
          void'($sscanf(line, "%s %h", cmd, a));
          repeat (2) @(posedge clk);
          @(negedge clk);
          if (irq !== a[Rings-1:0]) fail($sformatf("irq_o is %b, expected %b", irq, a[Rings-1:0]));
        end
        "ERRCLR": begin
          err_lo.delete();
          err_hi.delete();
          werr_lo.delete();
          werr_hi.delete();
          werr_resp.delete();
        end
        "WMEM": begin
          void'($sscanf(line, "%s %h %h %h %h", cmd, a, b, c, d));
          wr_aw_gap = a;
          wr_w_gap  = b;
          wr_b_min  = c;
          wr_b_max  = d;
        end
        "WSLOW": begin
          void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
          wslow_lo    = a;
          wslow_hi    = b;
          wslow_extra = c;
        end
        "WERR": begin
          void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
          werr_lo.push_back(a);
          werr_hi.push_back(b);
          werr_resp.push_back(c[1:0]);
        end
        "CUT": begin
          void'($sscanf(line, "%s %h %h %h %h", cmd, a, b, c, d));
          cuts.push_back('{base: a, stride: b, size: c, count: d, emitted: abort_bags});
        end
        "RATE": begin
          void'($sscanf(line, "%s %s %h %h", cmd, path, a, b));
          watch_rate(path, a, b);
        end
        "ROWS": begin
          void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
          watch_rows(a, b, c);
        end
        "IMG": begin
          void'($sscanf(line, "%s %s", cmd, path));
          check_image({image_dir, "/", path});
        end
        "EVMARK": begin
          desc_mark = desc_reads;
          cpl_mark  = cpl_writes;
        end
        "WAITEV": begin
          void'($sscanf(line, "%s %h %h", cmd, a, b));
          start = cycle;
          forever begin
            @(negedge clk);
            if (a == 2 ? write_in_progress() : a == 0 ? desc_reads > desc_mark : cpl_writes > cpl_mark)
            begin
              $display("TB: %s in progress at cycle %0d",
                       a == 2 ? "write burst" : a == 0 ? "descriptor read" : "completion write",
                       cycle);
              break;
            end
            if (cycle - start > longint'(b)) begin
              fail($sformatf(
                   "waited %0d cycles for a %s",
                   b,
                   a == 2 ? "write burst" : a == 0 ? "descriptor read" : "completion write"
                   ));
              break;
            end
          end
        end
        "CPLABORT": begin
          void'($sscanf(line, "%s %h %h %h %h %h %h", cmd, a, b, c, d, e, wide));
          check_abort_record(a, b[1:0], c[31:0], d[31:0], e[15:0], wide[0]);
        end
        "RF": begin
          void'($sscanf(line, "%s %h", cmd, a));
          apb_read(a[11:0], rdata, err);
          if (err || rdata != abort_bags)
            fail($sformatf(
                 "APB read %h: expected the record's bag %h, read %h, PSLVERR %b",
                 a[11:0],
                 abort_bags,
                 rdata,
                 err
                 ));
        end
        "SLOWADD": begin
          void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
          slow_more_lo.push_back(a);
          slow_more_hi.push_back(b);
          slow_more_extra.push_back(c);
        end
        "IDXARGAP": begin
          void'($sscanf(line, "%s %h", cmd, a));
          idx_ar_gap = a;
        end
        "JOBWATCH": begin
          logic [63:0] f;
          logic [63:0] g;
          void'($sscanf(line, "%s %h %h %h %h %h %h %h", cmd, a, b, c, d, e, f, g));
          job_reads.watch(a, b, c, d, e, f, g);
        end
        "JOBCHECK": job_reads.check_all();
        "WAITAR", "WAITARV": begin
          void'($sscanf(line, "%s %h %h %h", cmd, a, b, c));
          start = cycle;
          forever begin
            @(negedge clk);
            if (cmd == "WAITAR" ? job_reads.seen_read(a, b) : job_reads.presenting(a, b)) break;
            if (cycle - start > longint'(c)) begin
              fail($sformatf("waited %0d cycles for an index-port read of %h to %h", c, a, b));
              break;
            end
          end
        end
        "END": break;
        default: fail($sformatf("unknown program command '%s'", cmd));
      endcase
    end
    $fclose(fd);
    repeat (10) @(posedge clk);
    if (Cfg.training) begin
      dump_changes({image_dir, "/image.txt"});
      $display("METRIC write_peak %0d", write_peak());
      $display("TB: %0d records checked after the responses of their writes, %0d never written",
               watched_records(), open_records());
    end
    report_rates();
    $display("METRIC row_beats %0d", row_beats);
    begin
      longint held;
      longint stale;
      longint looked;
      held   = 0;
      stale  = 0;
      looked = 0;
      for (int p = 0; p < Ports; p++) begin
        held += port_held[p];
        stale += stale_beats[p];
        looked += written_in_lookup[p];
      end
      $display("METRIC row_held_cycles %0d", held);
      $display("METRIC row_stale_beats %0d", stale);
      $display("METRIC row_written_in_lookup %0d", looked);
    end
    $display("METRIC beat_slot_pct %0d", beat_slot_percent());
    $display("METRIC beat_rate_milli %0d", beat_rate_milli());
    $display("METRIC index_slot_pct %0d", index_slot_percent());
    for (int p = 0; p < Ports; p++) begin
      $display("METRIC port%0d_held_cycles %0d", p, port_held[p]);
      $display("METRIC port%0d_stale_beats %0d", p, stale_beats[p]);
      $display("METRIC port%0d_reads %0d", p, port_reads[p]);
      $display("METRIC port%0d_beats %0d", p, port_beats[p]);
      if (port_last[p] >= port_first[p] && port_first[p] >= 0)
        $display(
            "METRIC port%0d_busy_pct %0d",
            p,
            port_beats[p] * 100 / (port_last[p] - port_first[p] + 1)
        );
    end
    if (errors == 0)
      $display(
          "TB PASS: %0d steps, %0d cycles, %0d output beats, %0d write bursts",
          steps,
          cycle,
          sink.received,
          write_bursts()
      );
    else $display("TB FAIL: %0d errors", errors);
    $finish;
  end

  // APB slave is idle in reset
  a_apb_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_rsp.pready)
  else fail("APB: PREADY in reset");

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else fail("interrupt output unknown");

endmodule
