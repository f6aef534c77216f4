// Register block testbench in the training variant: job barrier, backward descriptor checks and
// cache registers

module tb_regs_train;

  import cur_pkg::*;

`ifdef TB_CFG
  localparam cfg_t Cfg = `TB_CFG;
`else
  localparam cfg_t Cfg = CfgTraining;
`endif
  localparam int unsigned Jobs = Cfg.jobs;
  localparam int unsigned RingSize = 64;
  localparam int unsigned Watchdog = 500_000;
  localparam longint unsigned DescBase = 64'h0000_0012_3456_7000;
  localparam longint unsigned CplBase = 64'h0000_0034_0000_1000;

  logic                                 clk;
  logic                                 rst_n;
  apb_req_t                             apb_req;
  apb_rsp_t                             apb_rsp;
  logic                                 desc_rd_valid;
  logic                                 desc_rd_ready;
  desc_rd_t                             desc_rd;
  logic                                 desc_beat_valid;
  logic                                 desc_beat_ready;
  desc_beat_t                           desc_beat;
  logic                                 cpl_wr_valid;
  logic                                 cpl_wr_ready;
  cpl_wr_t                              cpl_wr;
  logic                                 cpl_resp_valid;
  logic                                 cpl_resp_err;
  job_t       [Jobs-1:0]                job_table;
  logic                                 job_start_valid;
  logic                                 job_start_ready;
  logic       [JobW-1:0]                job_start;
  logic       [Jobs-1:0]                abort;
  logic                                 done_valid;
  logic                                 done_ready;
  done_t                                done;
  logic       [Rings-1:0]               irq;
  cache_ctrl_t                          cache_ctrl;
  cache_cmd_t                           cache_cmd;
  cache_cnt_t [Cfg.ports-1:0]           cache_cnt;

  cur_regs #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .apb_req_i        (apb_req),
      .apb_rsp_o        (apb_rsp),
      .desc_rd_valid_o  (desc_rd_valid),
      .desc_rd_ready_i  (desc_rd_ready),
      .desc_rd_o        (desc_rd),
      .desc_beat_valid_i(desc_beat_valid),
      .desc_beat_ready_o(desc_beat_ready),
      .desc_beat_i      (desc_beat),
      .cpl_wr_valid_o   (cpl_wr_valid),
      .cpl_wr_ready_i   (cpl_wr_ready),
      .cpl_wr_o         (cpl_wr),
      .cpl_resp_valid_i (cpl_resp_valid),
      .cpl_resp_err_i   (cpl_resp_err),
      .job_table_o      (job_table),
      .job_start_valid_o(job_start_valid),
      .job_start_ready_i(job_start_ready),
      .job_start_o      (job_start),
      .abort_o          (abort),
      .done_valid_i     (done_valid),
      .done_ready_o     (done_ready),
      .done_i           (done),
      .irq_o            (irq),
      .cache_ctrl_o     (cache_ctrl),
      .cache_cmd_o      (cache_cmd),
      .cache_cnt_i      (cache_cnt)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  longint  cycle;
  int      errors;
  int      job_count;
  desc_t   descs    [];
  status_e expect_status[];

  // APB accesses
  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    @(negedge clk);
    apb_req = '0;
    apb_req.psel = 1'b1;
    apb_req.pwrite = 1'b1;
    apb_req.paddr = addr;
    apb_req.pwdata = data;
    apb_req.pstrb = 4'hF;
    @(negedge clk);
    apb_req.penable = 1'b1;
    @(negedge clk);
    apb_req = '0;
  endtask

  logic slverr;

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    apb_req = '0;
    apb_req.psel = 1'b1;
    apb_req.paddr = addr;
    @(negedge clk);
    apb_req.penable = 1'b1;
    @(posedge clk);
    data = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    @(negedge clk);
    apb_req = '0;
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] value, logic error = 1'b0);
    logic [31:0] data;
    apb_read(addr, data);
    if (data != value || slverr != error) begin
      $error("read %03h: %h error %0d, expected %h error %0d", addr, data, slverr, value, error);
      errors++;
    end
  endtask

  // Count cache command pulses
  int     invalidates;
  int     unpins;
  int     clears;
  longint invalidate_cycle;
  int     invalidates_at_start;
  longint done_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cache_cmd.invalidate) begin
        invalidates++;
        invalidate_cycle = cycle;
      end
      if (cache_cmd.unpin) unpins++;
      if (cache_cmd.clear) clears++;
    end
  end

  task automatic expect_pulses(string what, int invalidate, int unpin, int clear);
    repeat (3) @(posedge clk);
    if (invalidates != invalidate || unpins != unpin || clears != clear) begin
      $error("%s: %0d invalidate, %0d unpin, %0d clear pulses, expected %0d, %0d, %0d", what,
             invalidates, unpins, clears, invalidate, unpin, clear);
      errors++;
    end
  endtask

  // Check the cache registers and their outputs before any job runs
  logic [11:0] gaps[] = '{12'h018, 12'h01C, 12'h028, 12'h02C, 12'h030, 12'h03C, 12'h0C0, 12'h0FC};

  task automatic check_cache_regs();
    logic [31:0] base_lo [PinWindows];
    logic [31:0] base_hi [PinWindows];
    logic [31:0] lines   [PinWindows];
    $display("cache registers: %0d lines a port, %0d ports", Cfg.cache_lines, Cfg.ports);
    expect_read(RegVersion, 32'h0001_0002);
    expect_read(RegBuild2, 32'(Cfg.cache_lines));
    expect_read(RegCacheCtrl, 0);

    // Enable, then disable, which invalidates once
    apb_write(RegCacheCtrl, 32'h1);
    expect_read(RegCacheCtrl, 1);
    if (!cache_ctrl.enable) begin
      $error("cache enable output low after CACHE_CTRL write");
      errors++;
    end
    apb_write(RegCacheCtrl, 32'h1);
    expect_pulses("enable", 0, 0, 0);
    apb_write(RegCacheCtrl, 32'h0);
    expect_read(RegCacheCtrl, 0);
    expect_pulses("disable", 1, 0, 0);
    apb_write(RegCacheCtrl, 32'h0);
    expect_pulses("disable again", 1, 0, 0);

    // Commands pulse once each and read 0
    apb_write(RegCacheCmd, 32'h7);
    expect_pulses("all commands", 2, 1, 1);
    apb_write(RegCacheCmd, 32'h2);
    expect_pulses("unpin", 2, 2, 1);
    apb_write(RegCacheCmd, 32'h4);
    expect_pulses("clear", 2, 2, 2);
    expect_read(RegCacheCmd, 0);

    // Pin windows read back and drive the outputs
    for (int w = 0; w < PinWindows; w++) begin
      logic [11:0] window;
      window = RegPinBase + RegPinStride * w;
      expect_read(window + PinCtrl, 0);
      base_lo[w] = $urandom;
      base_hi[w] = $urandom;
      lines[w]   = $urandom;
      apb_write(window + PinBaseLo, base_lo[w]);
      apb_write(window + PinBaseHi, base_hi[w]);
      apb_write(window + PinLines, lines[w]);
      apb_write(window + PinCtrl, (w % 2 == 0) ? 32'hFFFF_FFFF : 32'h0);
    end
    for (int w = 0; w < PinWindows; w++) begin
      logic [11:0] window;
      window = RegPinBase + RegPinStride * w;
      expect_read(window + PinBaseLo, {base_lo[w][31:6], 6'b0});
      expect_read(window + PinBaseHi, base_hi[w]);
      expect_read(window + PinLines, lines[w]);
      expect_read(window + PinCtrl, (w % 2 == 0) ? 1 : 0);
      if (cache_ctrl.pin[w].base != {base_hi[w], base_lo[w][31:6]} ||
          cache_ctrl.pin[w].lines != lines[w] || cache_ctrl.pin[w].enable != (w % 2 == 0)) begin
        $error("pin window %0d output differs from its registers", w);
        errors++;
      end
    end
    expect_pulses("pin windows", 2, 2, 2);

    // Counters of every port, 0 for ports and caches the build lacks
    for (int p = 0; p < MaxPorts; p++) begin
      logic [31:0] lookups;
      logic [31:0] hits;
      logic [31:0] overflows;
      lookups   = $urandom;
      hits      = $urandom;
      overflows = $urandom;
      if (p < Cfg.ports) cache_cnt[p] = '{lookups: lookups, hits: hits, pin_overflows: overflows};
      if (p >= Cfg.ports || Cfg.cache_lines == 0) begin
        lookups   = 0;
        hits      = 0;
        overflows = 0;
      end
      expect_read(RegCacheCntBase + RegCacheCntStride * p + CacheCntLookups, lookups);
      expect_read(RegCacheCntBase + RegCacheCntStride * p + CacheCntHits, hits);
      expect_read(RegCacheCntBase + RegCacheCntStride * p + CacheCntOverflows, overflows);
      expect_read(RegCacheCntBase + RegCacheCntStride * p + 12, 0, 1'b1);
    end

    // Gaps of the global page are unmapped
    foreach (gaps[k]) expect_read(gaps[k], 0, 1'b1);
  endtask


  // Build a valid forward or backward descriptor, some backward ones with a bad state base
  function automatic desc_t make_desc(int n, output status_e status);
    desc_t d;
    d = '0;
    d.dim = DimW'($urandom_range(1024, 1));
    d.log2_chunk = Log2ChunkW'($urandom_range(12, 4));
    d.row_fmt = 3'd0;
    d.pool = $urandom_range(1, 0) ? PoolSum : PoolMean;
    d.bag_count = $urandom_range(50, 0);
    d.offsets_addr = 64'h1000 * n;
    d.indices_addr = 64'h2000 * n;
    d.op = ($urandom_range(2, 0) == 0) ? OpBackward : OpForward;
    d.adagrad = $urandom_range(1, 0);
    d.state_base = {$urandom, $urandom};
    d.state_base[1:0] = ($urandom_range(2, 0) == 0) ? 2'($urandom_range(3, 1)) : 2'b00;
    d.cache_invalidate = $urandom_range(3, 0) == 0;
    d.cache_no_alloc = $urandom_range(1, 0);
    status = (d.op == OpBackward && d.adagrad && d.state_base[1:0] != 2'b00) ?
        StatusDescError : StatusOk;
    return d;
  endfunction

  // Serve descriptor reads from the ring image
  bit              desc_taken;
  longint unsigned desc_addr;
  int              serve_index;
  int              serve_beat;

  always @(posedge clk) begin
    if (rst_n && desc_rd_valid && desc_rd_ready) begin
      desc_taken = 1'b1;
      desc_addr  = desc_rd.addr;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      desc_beat_valid = 1'b0;
      if (desc_taken) begin
        serve_index = int'((desc_addr - DescBase) / DescBytes);
        serve_beat  = 0;
        desc_taken  = 1'b0;
      end
      if (serve_beat >= 0) begin
        desc_beat_valid = 1'b1;
        desc_beat.data  = descs[serve_index][IdxDataW*serve_beat+:IdxDataW];
        desc_beat.last  = (serve_beat == DescBeats - 1);
        desc_beat.err   = 1'b0;
        serve_beat++;
        if (serve_beat == DescBeats) serve_beat = -1;
      end
      desc_rd_ready = (serve_beat < 0);
    end
  end

  // Run started jobs for a while and report them done in start order
  int     running [$];
  longint finish  [$];
  bit     backward_run;
  int     overlap;
  int     starts;
  int     invalidate_jobs;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && job_start_valid && job_start_ready) begin
      bit backward;
      backward = job_table[job_start].desc.op == OpBackward;
      if (backward && running.size() != 0) begin
        $error("[%0d] backward job started beside %0d running jobs", cycle, running.size());
        errors++;
      end
      foreach (running[k]) begin
        if (job_table[running[k]].desc.op == OpBackward) begin
          $error("[%0d] job started while a backward job runs", cycle);
          errors++;
        end
      end
      // Invalidate once for a job that asks, after every earlier job, and never for another
      if (job_table[job_start].desc.cache_invalidate) begin
        if (running.size() != 0 || invalidates - invalidates_at_start != 1
            || invalidate_cycle <= done_cycle) begin
          $error("[%0d] invalidating job started with %0d running, %0d pulses since the last start",
                 cycle, running.size(), invalidates - invalidates_at_start);
          errors++;
        end
        invalidate_jobs++;
      end else if (invalidates != invalidates_at_start) begin
        $error("[%0d] cache invalidated for a job without the bit", cycle);
        errors++;
      end
      invalidates_at_start = invalidates;
      begin
        int n;
        n = int'(job_table[job_start].desc.offsets_addr / 64'h1000) - 1;
        if (job_table[job_start].desc.cache_no_alloc != descs[n].cache_no_alloc ||
            job_table[job_start].desc.cache_invalidate != descs[n].cache_invalidate) begin
          $error("[%0d] job table drops the cache bits of descriptor %0d", cycle, n);
          errors++;
        end
      end
      running.push_back(job_start);
      finish.push_back(cycle + $urandom_range(60, 5));
      if (running.size() > overlap) overlap = running.size();
      starts++;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      job_start_ready = $urandom_range(3, 0) != 0;
      done_valid = 1'b0;
      if (running.size() != 0 && finish[0] <= cycle) begin
        desc_t d;
        d = job_table[running[0]].desc;
        done = '0;
        done.job = JobW'(running[0]);
        done.status = StatusOk;
        done.bags = d.bag_count;
        done_valid = 1'b1;
        done_cycle = cycle;
        void'(running.pop_front());
        void'(finish.pop_front());
      end
    end
  end

  // Take completion writes and check each record in descriptor order
  int     records;
  longint resp_due;

  always @(negedge clk) begin
    if (rst_n) begin
      cpl_wr_ready = 1'b1;
      cpl_resp_valid = 1'b0;
      cpl_resp_err = 1'b0;
      if (resp_due >= 0 && cycle >= resp_due) begin
        cpl_resp_valid = 1'b1;
        resp_due = -1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && cpl_wr_valid && cpl_wr_ready) begin
      cpl_rec_t rec;
      rec = cpl_wr.rec;
      if (records >= job_count || cpl_wr.addr != CplBase + 16 * (records % RingSize)
          || rec.desc_index != DescIdxW'(records % RingSize)
          || rec.status != expect_status[records]
          || rec.bags_emitted != ((expect_status[records] == StatusOk) ? descs[records].bag_count : 0)) begin
        $error("[%0d] record %0d: status %0h index %0d bags %0d, expected status %0h bags %0d", cycle,
               records, rec.status, rec.desc_index, rec.bags_emitted, expect_status[records],
               descs[records].bag_count);
        errors++;
      end
      records++;
      resp_due = cycle + $urandom_range(8, 1);
    end
  end

  initial begin
    logic [31:0] value;
    longint      start;
    int          backward_jobs;
    int          bad_base;
    if (!$value$plusargs("jobs=%d", job_count)) job_count = 60;
    if (job_count > RingSize - 6) job_count = RingSize - 6;
    errors = 0;
    cycle = 0;
    records = 0;
    resp_due = -1;
    desc_taken = 1'b0;
    serve_beat = -1;
    overlap = 0;
    starts = 0;
    invalidate_jobs = 0;
    invalidates = 0;
    unpins = 0;
    clears = 0;
    invalidate_cycle = -1;
    done_cycle = -1;
    cache_cnt = '0;
    backward_jobs = 0;
    bad_base = 0;
    descs = new[job_count];
    expect_status = new[job_count];
    for (int n = 0; n < job_count; n++) begin
      descs[n] = make_desc(n + 1, expect_status[n]);
      if (descs[n].op == OpBackward) backward_jobs++;
      if (expect_status[n] == StatusDescError) bad_base++;
    end
    apb_req = '0;
    desc_rd_ready = 1'b0;
    desc_beat_valid = 1'b0;
    desc_beat = '0;
    cpl_wr_ready = 1'b0;
    cpl_resp_valid = 1'b0;
    cpl_resp_err = 1'b0;
    job_start_ready = 1'b0;
    done_valid = 1'b0;
    done = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    $display("regs_train test: %0d jobs, %0d backward, %0d with a misaligned state base",
             job_count, backward_jobs, bad_base);

    // Read the build registers
    apb_read(RegBuild1, value);
    if (value != {15'b0, 1'b1, 16'(Cfg.reads)}) begin
      $error("BUILD1 reads %h, expected %h", value, {15'b0, 1'b1, 16'(Cfg.reads)});
      errors++;
    end

    check_cache_regs();
    invalidates_at_start = invalidates;

    // Set up ring 0 and submit every descriptor
    apb_write(RegRingBase + RingDescBaseLo, DescBase[31:0]);
    apb_write(RegRingBase + RingDescBaseHi, DescBase[63:32]);
    apb_write(RegRingBase + RingDescSize, RingSize);
    apb_write(RegRingBase + RingCplBaseLo, CplBase[31:0]);
    apb_write(RegRingBase + RingCplBaseHi, CplBase[63:32]);
    apb_write(RegRingBase + RingCplSize, RingSize);
    apb_write(RegRingBase + RingCtrl, 32'h1);
    apb_write(RegRingBase + RingDescTail, job_count);
    start = cycle;
    while (records < job_count && cycle - start < Watchdog) @(posedge clk);
    if (records < job_count) begin
      $error("watchdog: %0d of %0d records written", records, job_count);
      errors++;
    end
    $display("%0d records, %0d jobs started, %0d after an invalidate, at most %0d running at once",
             records, starts, invalidate_jobs, overlap);
    if (invalidate_jobs == 0) begin
      $error("no job asked for an invalidate before its start");
      errors++;
    end
    if (overlap < 2) begin
      $error("forward jobs never ran side by side");
      errors++;
    end
    if (errors == 0) $display("PASS: regs_train unit test");
    else $error("FAIL: regs_train unit test, %0d errors", errors);
    $finish;
  end

endmodule
