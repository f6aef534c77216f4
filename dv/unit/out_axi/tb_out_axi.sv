// Write port unit testbench with a model of the caches' snoop acknowledge

module tb_out_axi;

  import cur_pkg::*;

`ifdef TB_CFG
  localparam cfg_t Cfg = `TB_CFG;
`else
  localparam cfg_t Cfg = CfgTraining;
`endif
  localparam int unsigned Ports = Cfg.ports;
  localparam bit Snoop = Cfg.cache_lines != 0;
  localparam int unsigned Jobs = Cfg.jobs;
  localparam longint unsigned UpdBase = 64'h0000_0040_0000_0000;
  localparam longint unsigned FwdBase = 64'h0000_0001_0000_0000;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b1;
  job_t        [    Jobs-1:0] job_table;
  logic                       obeat_valid;
  logic                       obeat_ready;
  obeat_t                     obeat;
  logic        [RowDataW-1:0] obeat_data;
  logic                       wcmd_valid;
  logic                       wcmd_ready;
  wcmd_t                      wcmd;
  logic                       wdata_valid;
  logic                       wdata_ready;
  wdata_t                     wdata;
  logic                       wresp_valid;
  wresp_t                     wresp;
  wr_axi_req_t                wr_req;
  wr_axi_rsp_t                wr_rsp;
  logic                       done_valid;
  logic                       done_ready;
  done_t                      done;
  logic        [   Ports-1:0] snoop_valid;
  logic        [   Ports-1:0] snoop_ready;
  snoop_t                     snoop;

  always #5 clk = ~clk;

  cur_out_axi #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .job_table_i      (job_table),
      .obeat_valid_i    (obeat_valid),
      .obeat_ready_o    (obeat_ready),
      .obeat_i          (obeat),
      .obeat_data_i     (obeat_data),
      .upd_wcmd_valid_i (wcmd_valid),
      .upd_wcmd_ready_o (wcmd_ready),
      .upd_wcmd_i       (wcmd),
      .upd_wdata_valid_i(wdata_valid),
      .upd_wdata_ready_o(wdata_ready),
      .upd_wdata_i      (wdata),
      .upd_wresp_valid_o(wresp_valid),
      .upd_wresp_o      (wresp),
      .wr_axi_req_o     (wr_req),
      .wr_axi_rsp_i     (wr_rsp),
      .done_valid_o     (done_valid),
      .done_ready_i     (done_ready),
      .done_o           (done),
      .snoop_valid_o    (snoop_valid),
      .snoop_ready_i    (snoop_ready),
      .snoop_o          (snoop)
  );

  // Expected and written memory bytes
  byte unsigned expected          [longint unsigned];
  bit           poisoned_lines    [longint unsigned];
  int           poisoned_seen = 0;
  byte unsigned written           [longint unsigned];
  int           errors = 0;
  int           write_errors = 0;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endtask

  // Jobs: output layout, bags, and the completion that ends each
  typedef struct {
    int              job;
    longint unsigned base;
    int              stride;
    int              dim;
    int              fmt;
    int              bags;
    int              fail_first;   // bags whose writes answer SLVERR, or -1
    int              fail_second;
    logic [255:0]    zeroed;       // bags that carry the zeroed flag
  } plan_t;

  plan_t active[Jobs];
  int failed_min[Jobs];
  int burst_bag[256];
  bit optional[longint unsigned];


  // Memory timing: ready percentages and response latency
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int b_latency_min = 20;
  int b_latency_max = 300;
  bit quiet = 0;

  // Record each accepted AW until its W beats are done
  typedef struct {
    logic [WrIdW-1:0] id;
    longint unsigned  addr;
    int               beats;
    int               job;
  } burst_t;

  burst_t aw_queue[$];
  int w_beat = 0;
  bit id_busy[256];
  longint unsigned b_due[256];
  int b_job[256];
  int bursts_open[Jobs];
  int upd_bursts_open = 0;
  longint unsigned cycle = 0;
  longint unsigned w_beats = 0;
  longint unsigned first_w = 0;
  longint unsigned last_w = 0;

  function automatic int job_of(longint unsigned addr);
    if (addr >= UpdBase) return -1;
    return int'((addr - FwdBase) >> 28);
  endfunction

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Bursts answered by the memory and not yet snooped by every cache, in response order
  typedef struct {
    logic [WrIdW-1:0] id;
    longint unsigned  addr;
    int               beats;
    int               job;
    int               tag;
  } answered_t;

  answered_t answered[$];
  longint unsigned burst_addr[256];
  int burst_beats[256];
  int upd_unsnooped[1024];
  int snoops = 0;

  function automatic int tag_of(longint unsigned addr);
    return int'((addr - UpdBase) >> 13);
  endfunction

  // Close a burst once every cache has snooped it
  function automatic void burst_snooped(answered_t burst);
    if (burst.job >= 0) bursts_open[burst.job]--;
    else begin
      upd_bursts_open--;
      upd_unsnooped[burst.tag]--;
    end
    snoops++;
  endfunction

  // Write error stop: the B transfer of a failing row's last response, moved on by the modelled
  // snoop of one line a cycle where there is a cache, and the first AW of each later row
  localparam int unsigned StopCycles = 4;
  bit stop_check = 0;
  bit burst_first[256];
  longint unsigned aw_cycle[256];
  longint unsigned snoop_end = 0;
  longint signed stop_at[Jobs];
  longint unsigned stop_b[Jobs];
  int row_answers[longint unsigned];
  bit row_failed[longint unsigned];
  int stop_rows = 0;
  longint signed stop_latest = -1;
  longint signed stop_latest_snoop = 0;
  longint signed stop_margin = -1;

  function automatic int bursts_of(int job, int bag);
    longint unsigned row;
    int bytes;
    row   = active[job].base + longint'(bag) * active[job].stride;
    bytes = active[job].dim * ((active[job].fmt == OutFp32) ? 4 : 2);
    return ((row / 4096) == ((row + bytes - 1) / 4096)) ? 1 : 2;
  endfunction

  function automatic void check_start(int job, int bag, longint unsigned at);
    if (!stop_check || stop_at[job] < 0 || longint'(at) <= stop_at[job]) return;
    stop_rows++;
    if (longint'(at) - stop_at[job] > stop_margin) stop_margin = longint'(at) - stop_at[job];
    if (longint'(at - stop_b[job]) > stop_latest) begin
      stop_latest = longint'(at - stop_b[job]);
      stop_latest_snoop = stop_at[job] - longint'(stop_b[job]);
    end
    if (longint'(at) > stop_at[job] + StopCycles)
      fail($sformatf(
           "job %0d: row of bag %0d starts %0d cycles after the failing response",
           job,
           bag,
           at - stop_b[job]
           ));
  endfunction

  // Snoop a burst one line a cycle, from 2 cycles after its B transfer or after the burst before
  function automatic longint unsigned snoop_burst(int beats);
    snoop_end = ((cycle + 2 > snoop_end + 1) ? cycle + 2 : snoop_end + 1) + beats - 1;
    return Snoop ? snoop_end : cycle;
  endfunction

  always @(negedge clk) begin
    if (rst_n && wr_rsp.b_valid && wr_req.b_ready && b_job[wr_rsp.b.id] >= 0) begin
      int job;
      longint unsigned key;
      longint unsigned done_at;
      job = b_job[wr_rsp.b.id];
      key = (longint'(job) << 32) | longint'(burst_bag[wr_rsp.b.id]);
      done_at = snoop_burst(burst_beats[wr_rsp.b.id]);
      if (!row_answers.exists(key)) begin
        row_answers[key] = 0;
        row_failed[key]  = 1'b0;
      end
      row_answers[key]++;
      if (wr_rsp.b.resp != AxiRespOkay) row_failed[key] = 1'b1;
      if (row_answers[key] == bursts_of(
              job, burst_bag[wr_rsp.b.id]
          ) && row_failed[key] && stop_at[job] < 0) begin
        stop_at[job] = longint'(done_at);
        stop_b[job]  = cycle;
      end
    end else if (rst_n && wr_rsp.b_valid && wr_req.b_ready) begin
      void'(snoop_burst(burst_beats[wr_rsp.b.id]));
    end
  end

  // Drive the ready signals and B responses; a response stays until BREADY takes it
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_rsp <= '0;
    end else begin
      int pick;
      wr_rsp.aw_ready <= quiet ? 1'b0 : ($urandom_range(99) < aw_ready_pct);
      wr_rsp.w_ready  <= quiet ? 1'b0 : ($urandom_range(99) < w_ready_pct);
      if (wr_rsp.b_valid && wr_req.b_ready) begin
        answered_t burst;
        burst.id    = wr_rsp.b.id;
        burst.addr  = burst_addr[wr_rsp.b.id];
        burst.beats = burst_beats[wr_rsp.b.id];
        burst.job   = b_job[wr_rsp.b.id];
        burst.tag   = (burst.job < 0) ? tag_of(burst.addr) : -1;
        id_busy[wr_rsp.b.id] = 1'b0;
        if (Snoop) answered.push_back(burst);
        else burst_snooped(burst);
      end
      if (!wr_rsp.b_valid || wr_req.b_ready) begin
        wr_rsp.b_valid <= 1'b0;
        pick = -1;
        for (int k = 0; k < 8 && pick < 0; k++) begin
          int id;
          id = $urandom_range(255);
          if (id_busy[id] && b_due[id] != 0 && b_due[id] <= cycle) pick = id;
        end
        if (pick >= 0) begin
          int job;
          bit error;
          job = b_job[pick];
          error = job >= 0 && (burst_bag[pick] == active[job].fail_first ||
                               burst_bag[pick] == active[job].fail_second);
          if (error && !burst_first[pick] && $urandom_range(1) == 0) error = 1'b0;
          if (error && (failed_min[job] < 0 || burst_bag[pick] < failed_min[job]))
            failed_min[job] = burst_bag[pick];
          wr_rsp.b_valid <= 1'b1;
          wr_rsp.b.id    <= WrIdW'(pick);
          wr_rsp.b.resp  <= error ? AxiRespSlverr : AxiRespOkay;
          b_due[pick] = 0;
        end
      end
    end
  end

  // Acknowledge each snoop per cache after a random delay, or after one cycle a line as a cache
  // does in the rate phase
  int ack_max = 40;
  bit ack_per_line = 0;
  int ack_wait[Ports];
  bit acked[Ports];

  always @(negedge clk) begin
    snoop_ready = '0;
    if (rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        if (snoop_valid[p]) begin
          if (ack_wait[p] < 0) begin
            if (ack_per_line) ack_wait[p] = snoop.len;
            else if ($urandom_range(9) == 0) ack_wait[p] = $urandom_range(4 * ack_max, ack_max);
            else ack_wait[p] = $urandom_range(ack_max / 4);
          end
          if (ack_wait[p] == 0) snoop_ready[p] = 1'b1;
          else ack_wait[p]--;
        end
      end
    end
  end

  // Check each snoop against the oldest answered burst, and close it after the last acknowledge
  always @(posedge clk) begin
    if (rst_n) begin
      if (!Snoop && snoop_valid != '0) fail("snoop without a cache");
      for (int p = 0; p < Ports; p++) begin
        if (snoop_valid[p]) begin
          if (answered.size() == 0) begin
            fail($sformatf("port %0d snoop with no burst answered", p));
          end else if (acked[p]) begin
            fail($sformatf("port %0d snooped twice", p));
          end else if (snoop.line != answered[0].addr >> 6 || snoop.len != answered[0].beats - 1)
            begin
            fail($sformatf(
                 "port %0d snoop of line %h len %0d, expected burst %0d at %h with %0d beats",
                 p,
                 snoop.line,
                 snoop.len,
                 answered[0].id,
                 answered[0].addr,
                 answered[0].beats
                 ));
          end
          if (snoop_ready[p]) begin
            acked[p] = 1'b1;
            ack_wait[p] = -1;
          end
        end
      end
      if (answered.size() != 0 && acked.and() == 1'b1) begin
        burst_snooped(answered.pop_front());
        foreach (acked[p]) acked[p] = 1'b0;
      end
    end
  end

  // Check AW and W transfers, and apply the strobed bytes. Monitors and drivers work on the
  // falling edge, where every handshake signal is stable until the rising edge that takes it.
  always @(negedge clk) begin
    if (rst_n) begin
      if (!Snoop && !wr_req.b_ready) fail("BREADY low outside reset");
      if (wr_req.aw_valid && wr_rsp.aw_ready) begin
        burst_t burst;
        longint unsigned addr;
        addr = wr_req.aw.addr;
        if (addr % 64 != 0) fail($sformatf("AWADDR %h not a multiple of 64", addr));
        if (wr_req.aw.len > 63) fail($sformatf("AWLEN %0d", wr_req.aw.len));
        if ((addr % 4096) + 64 * (wr_req.aw.len + 1) > 4096)
          fail($sformatf("burst at %h crosses 4 KB", addr));
        if (wr_req.aw.size != 3'd6 || wr_req.aw.burst != AxiBurstIncr) fail("AWSIZE or AWBURST");
        if (id_busy[wr_req.aw.id])
          fail($sformatf("AWID %0d reused while outstanding", wr_req.aw.id));
        id_busy[wr_req.aw.id] = 1'b1;
        b_due[wr_req.aw.id] = 0;
        burst.id = wr_req.aw.id;
        burst.addr = addr;
        burst.beats = wr_req.aw.len + 1;
        burst.job = job_of(addr);
        b_job[wr_req.aw.id] = burst.job;
        aw_cycle[wr_req.aw.id] = cycle;
        burst_addr[wr_req.aw.id] = addr;
        burst_beats[wr_req.aw.id] = burst.beats;
        if (burst.job >= 0) bursts_open[burst.job]++;
        else begin
          upd_bursts_open++;
          upd_unsnooped[tag_of(addr)]++;
        end
        aw_queue.push_back(burst);
      end
      if (wr_req.w_valid && wr_rsp.w_ready) begin
        w_beats++;
        if (first_w == 0) first_w = cycle;
        last_w = cycle;
        if (aw_queue.size() == 0) begin
          fail("W beat before its AW");
        end else begin
          burst_t head;
          longint unsigned base;
          head = aw_queue[0];
          base = head.addr + 64 * w_beat;
          if (poisoned_lines.exists(base)) begin
            if (wr_req.w.strb != '0) fail($sformatf("strobes on the poisoned beat at %h", base));
            poisoned_seen++;
          end else if (wr_req.w.strb == '0) fail("W beat without strobes");
          if (w_beat == 0 && head.job >= 0) begin
            longint unsigned first;
            first = base;
            while (!wr_req.w.strb[first-base]) first++;
            burst_bag[head.id]   = int'((first - active[head.job].base) / active[head.job].stride);
            burst_first[head.id] = (first - active[head.job].base) % active[head.job].stride == 0;
            if (burst_first[head.id]) check_start(head.job, burst_bag[head.id], aw_cycle[head.id]);
          end
          for (int n = 0; n < 64; n++) begin
            if (wr_req.w.strb[n]) begin
              if (!expected.exists(base + n))
                fail($sformatf("strobe on byte %h outside every row", base + n));
              else if (written.exists(base + n)) fail($sformatf("byte %h written twice", base + n));
              written[base+n] = wr_req.w.data[8*n+:8];
            end
          end
          w_beat++;
          if ((w_beat == head.beats) != wr_req.w.last) fail("WLAST does not match AWLEN");
          if (w_beat == head.beats) begin
            w_beat = 0;
            b_due[head.id] = cycle + $urandom_range(b_latency_max, b_latency_min);
            void'(aw_queue.pop_front());
          end
        end
      end
    end
  end


  plan_t plans[$];
  int jobs_done = 0;
  int jobs_sent = 0;
  bit job_busy[Jobs];

  // Zeroed bit of a record that holds the bags below a count
  function automatic logic zeroed_below(plan_t plan, int bags);
    for (int bag = 0; bag < bags; bag++) begin
      if (plan.zeroed[bag]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Forward driver: the beats of every bag from element 0, then the job end token
  task automatic send_job(plan_t plan);
    int bytes;
    int beats;
    bytes = plan.dim * ((plan.fmt == OutFp32) ? 4 : 2);
    beats = (bytes + 63) / 64;
    for (int bag = 0; bag < plan.bags; bag++) begin
      longint unsigned row;
      row = plan.base + longint'(bag) * plan.stride;
      for (int k = 0; k < beats; k++) begin
        logic [RowDataW-1:0] data;
        for (int w = 0; w < RowDataW / 32; w++) data[32*w+:32] = $urandom;
        for (int n = 0; n < 64; n++) begin
          if (64 * k + n < bytes) expected[row+64*k+n] = data[8*n+:8];
        end
        obeat = '0;
        obeat.job = JobW'(plan.job);
        obeat.bag = BagW'(bag);
        obeat.last = (k == beats - 1);
        obeat.zeroed = plan.zeroed[bag];
        obeat.keep = '1;
        obeat_data = data;
        obeat_valid = 1'b1;
        while (!obeat_ready) @(negedge clk);
        @(negedge clk);
        obeat_valid = 1'b0;
        if (aw_ready_pct < 100 && $urandom_range(9) == 0) @(negedge clk);
      end
    end
    obeat = '0;
    obeat.job_end = 1'b1;
    obeat.job = JobW'(plan.job);
    obeat.status = StatusOk;
    obeat.bags = BagW'(plan.bags);
    obeat.zeroed = zeroed_below(plan, plan.bags);
    obeat_valid = 1'b1;
    while (!obeat_ready) @(negedge clk);
    @(negedge clk);
    obeat_valid = 1'b0;
  endtask

  // Update driver: commands with beats already in memory layout
  int upd_sent = 0;
  int upd_answered = 0;
  bit tag_open[1024];

  task automatic send_update(int number);
    longint unsigned addr;
    int bytes;
    int beats;
    int poison_from;
    addr = UpdBase + 64'(number) * 8192 + $urandom_range(4095);
    bytes = $urandom_range(4096, 1);
    beats = int'(((addr % 64) + bytes + 63) / 64);
    wcmd = '{addr: addr, bytes: WrBytesW'(bytes), tag: WrTagW'(number)};
    tag_open[number] = 1'b1;
    wcmd_valid = 1'b1;
    while (!wcmd_ready) @(negedge clk);
    @(negedge clk);
    wcmd_valid  = 1'b0;
    // Poison every beat from a random one on in a quarter of the writes
    poison_from = ($urandom_range(3) == 0) ? $urandom_range(beats - 1) : beats;
    for (int k = 0; k < beats; k++) begin
      longint unsigned line;
      logic [RowDataW-1:0] data;
      line = (addr & ~64'd63) + 64 * k;
      for (int w = 0; w < RowDataW / 32; w++) data[32*w+:32] = $urandom;
      for (int n = 0; n < 64; n++) begin
        if (k < poison_from && line + n >= addr && line + n < addr + bytes)
          expected[line+n] = data[8*n+:8];
      end
      if (k >= poison_from) poisoned_lines[line] = 1'b1;
      wdata = '{data: data, last: k == beats - 1, poison: k >= poison_from};
      wdata_valid = 1'b1;
      while (!wdata_ready) @(negedge clk);
      @(negedge clk);
      wdata_valid = 1'b0;
    end
    upd_sent++;
  endtask

  // Check completions: in job order, after every response of the job
  always @(negedge clk) begin
    if (rst_n && done_valid && done_ready) begin
      if (plans.size() == 0) begin
        fail("completion without a job");
      end else begin
        plan_t plan;
        plan = plans.pop_front();
        if (done.job != JobW'(plan.job))
          fail($sformatf("completion of job %0d, expected %0d", done.job, plan.job));
        if (failed_min[plan.job] >= 0) begin
          if (done.status != StatusWriteError || done.error_bag != BagW'(failed_min[plan.job]) ||
              done.bags != BagW'(failed_min[plan.job]) || done.error_pos != '0)
            fail($sformatf(
                 "job %0d: status %h at bag %0d, expected a write error at bag %0d",
                 plan.job,
                 done.status,
                 done.error_bag,
                 failed_min[plan.job]
                 ));

          // Rows from the failed bag on may or may not land
          for (int bag = failed_min[plan.job]; bag < plan.bags; bag++) begin
            longint unsigned row;
            row = plan.base + longint'(bag) * plan.stride;
            for (int n = 0; n < plan.dim * ((plan.fmt == OutFp32) ? 4 : 2); n++)
            optional[row+n] = 1'b1;
          end
          write_errors++;
        end else if (done.status != StatusOk || done.bags != BagW'(plan.bags)) begin
          fail($sformatf(
               "job %0d: status %h bags %0d error bag %0d, expected %0d bags",
               plan.job,
               done.status,
               done.bags,
               done.error_bag,
               plan.bags
               ));
        end
        begin
          int emitted;
          emitted = (failed_min[plan.job] >= 0) ? failed_min[plan.job] : plan.bags;
          if (done.zeroed != zeroed_below(plan, emitted))
            fail($sformatf(
                 "job %0d: zeroed %0d with %0d bags emitted", plan.job, done.zeroed, emitted));
        end
        if (bursts_open[plan.job] != 0 || aw_queue.size() != 0 && aw_queue[0].job == plan.job)
          fail($sformatf(
               "job %0d completed with %0d bursts open or not snooped",
               plan.job,
               bursts_open[plan.job]
               ));
        job_busy[plan.job] = 1'b0;
        jobs_done++;
      end
    end
    if (rst_n && wresp_valid) begin
      if (!tag_open[wresp.tag]) fail($sformatf("response of tag %0d not open", wresp.tag));
      if (upd_unsnooped[wresp.tag] != 0)
        fail($sformatf(
             "response of tag %0d before the snoop of %0d of its bursts",
             wresp.tag,
             upd_unsnooped[wresp.tag]
             ));
      if (wresp.err) fail("update write error");
      tag_open[wresp.tag] = 1'b0;
      upd_answered++;
    end
  end

  // Compare every expected byte with the written one
  task automatic check_memory(string phase);
    int missing;
    missing = 0;
    foreach (expected[addr]) begin
      if (!written.exists(addr)) begin
        if (optional.exists(addr)) continue;
        missing++;
        if (missing <= 5) fail($sformatf("%s: byte %h never written", phase, addr));
      end else if (written[addr] != expected[addr]) begin
        fail($sformatf("%s: byte %h is %h, expected %h", phase, addr, written[addr], expected[addr]
             ));
      end
    end
    $display("%s: %0d bytes checked, %0d jobs, %0d with write errors, %0d update writes, %0d %s",
             phase, expected.num(), jobs_done, write_errors, upd_answered, snoops,
             Snoop ? "bursts snooped" : "bursts answered");
    $display("%s: %0d poisoned W beats sent without strobes", phase, poisoned_seen);
    if (upd_answered > 20 && poisoned_seen == 0) fail($sformatf("%s: no poisoned W beat", phase));
  endtask

  function automatic plan_t random_plan(int job, int number);
    plan_t plan;
    plan.job = job;
    plan.fmt = $urandom_range(2);
    plan.dim = ($urandom_range(3) == 0) ? $urandom_range(1024, 1) : $urandom_range(40, 1);
    if (plan.fmt != OutFp32 && plan.dim == 1024) plan.dim = 1023;
    plan.bags = $urandom_range(20, 1);
    plan.stride = plan.dim * ((plan.fmt == OutFp32) ? 4 : 2) + $urandom_range(70);
    plan.fail_first = -1;
    plan.fail_second = -1;
    plan.zeroed = '0;
    if (number % 2 == 0) begin
      for (int bag = 0; bag < plan.bags; bag++) plan.zeroed[bag] = $urandom_range(3) == 0;
    end
    if (number % 5 == 3) begin
      plan.fail_first  = $urandom_range(plan.bags - 1);
      plan.fail_second = $urandom_range(plan.bags - 1);
    end
    plan.base = FwdBase + (longint'(job) << 28) + longint'(number) * 64'h10_0000 +
        $urandom_range(8191);
    return plan;
  endfunction

  task automatic set_job(plan_t plan);
    active[plan.job] = plan;
    failed_min[plan.job] = -1;
    stop_at[plan.job] = -1;
    for (int bag = 0; bag < 256; bag++) begin
      row_answers.delete((longint'(plan.job) << 32) | longint'(bag));
      row_failed.delete((longint'(plan.job) << 32) | longint'(bag));
    end
    job_table[plan.job] = '0;
    job_table[plan.job].desc.out_base = plan.base;
    job_table[plan.job].desc.out_stride = plan.stride;
    job_table[plan.job].desc.dim = DimW'(plan.dim);
    job_table[plan.job].desc.out_fmt = 2'(plan.fmt);
  endtask

  initial begin
    int seed;
    int rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;
    job_table   = '0;
    obeat_valid = 1'b0;
    wcmd_valid  = 1'b0;
    wdata_valid = 1'b0;
    done_ready  = 1'b1;
    snoop_ready = '0;
    foreach (ack_wait[p]) ack_wait[p] = -1;
    foreach (acked[p]) acked[p] = 1'b0;

    // Assert reset with an edge, so the flops clear before the first clock
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    @(negedge clk);

    // Random jobs and update writes under random ready and latency
    fork
      begin
        for (int number = 0; number < rounds; number++) begin
          plan_t plan;
          int job;
          job = number % Jobs;
          while (job_busy[job]) @(negedge clk);
          plan = random_plan(job, number);
          set_job(plan);
          job_busy[job] = 1'b1;
          plans.push_back(plan);
          send_job(plan);
          jobs_sent++;
        end
      end
      begin
        for (int number = 0; number < rounds; number++) begin
          send_update(number);
          repeat ($urandom_range(30)) @(negedge clk);
        end
      end
    join
    while ((jobs_done < jobs_sent || upd_answered < upd_sent) && cycle < 2000000) @(negedge clk);
    if (jobs_done != jobs_sent || upd_answered != upd_sent)
      fail("jobs or update writes not answered");
    check_memory("random");

    // Rate: rows of 16 beats at an unaligned base while the memory takes every beat
    expected.delete();
    written.delete();
    aw_ready_pct  = 100;
    w_ready_pct   = 100;
    b_latency_min = 400;
    b_latency_max = 400;
    ack_per_line  = 1;
    begin
      plan_t plan;
      plan = '{
          job: 0,
          base: FwdBase + 64'h40_0000 + 5,
          stride: 1024 + 64,
          dim: 256,
          fmt: OutFp32,
          bags: 200,
          fail_first: -1,
          fail_second: -1,
          zeroed: '0
      };
      while (job_busy[0]) @(negedge clk);
      set_job(plan);
      job_busy[0] = 1'b1;
      plans.push_back(plan);
      w_beats = 0;
      first_w = 0;
      send_job(plan);
      while (job_busy[0]) @(negedge clk);
      $display("rate: %0d W beats in %0d cycles", w_beats, last_w - first_w + 1);
      if (w_beats * 100 < 97 * (last_w - first_w + 1)) fail("W channel below 97% of cycles");
    end
    check_memory("rate");

    // Write error stop: rows of one or two bursts, each answered after 1 to 60 cycles, one failing
    // bag, and zeroed bags below it, at it or only above it
    expected.delete();
    written.delete();
    optional.delete();
    b_latency_min = 1;
    b_latency_max = 60;
    stop_check    = 1;
    for (int number = 0; number < 24; number++) begin
      plan_t plan;
      int bytes;
      int job;
      job = number % Jobs;
      while (job_busy[job]) @(negedge clk);
      plan.job    = job;
      plan.fmt    = OutFp32;
      plan.dim    = (number % 2 == 0) ? $urandom_range(64, 1) : $urandom_range(128, 16);
      plan.bags   = $urandom_range(80, 40);
      plan.stride = 4096;
      bytes       = 4 * plan.dim;
      plan.base   = FwdBase + (longint'(job) << 28) + longint'(100 + number) * 64'h10_0000;
      if (number % 2 == 0) plan.base += $urandom_range(4096 - bytes);
      else plan.base += 4096 - $urandom_range(bytes - 1, 1);
      plan.fail_first  = $urandom_range(plan.bags / 2, 2);
      plan.fail_second = -1;
      plan.zeroed      = '0;
      for (int bag = plan.fail_first; bag < plan.bags; bag++)
      plan.zeroed[bag] = $urandom_range(2) == 0;
      case ((number / 2) % 3)
        0: plan.zeroed[plan.fail_first+$urandom_range(1)] = 1'b1;
        1: plan.zeroed[$urandom_range(plan.fail_first-1)] = 1'b1;
        default: plan.zeroed[plan.fail_first] = 1'b0;
      endcase
      set_job(plan);
      job_busy[job] = 1'b1;
      plans.push_back(plan);
      send_job(plan);
    end
    for (int job = 0; job < Jobs; job++) begin
      while (job_busy[job]) @(negedge clk);
    end
    check_memory("stop");
    $display("stop: %0d rows started after a failing response, the latest %0d cycles after it%s",
             stop_rows, stop_latest, Snoop ? $sformatf(" (its snoop ended %0d cycles after it)",
                                                       stop_latest_snoop) : "");
    $display("stop: a row started at most %0d cycles after the response%s took effect, limit %0d",
             stop_margin, Snoop ? " and its snoop" : "", StopCycles);
    if (stop_rows == 0) fail("no row started after a failing response");
    if (Snoop && (answered.size() != 0 || upd_bursts_open != 0)) fail("bursts never snooped");

    if (errors == 0) $display("PASS: write port");
    else $display("FAIL: write port, %0d errors", errors);
    $finish;
  end

  initial begin
    #50000000;
    $display("FAIL: timeout");
    $finish;
  end

endmodule
