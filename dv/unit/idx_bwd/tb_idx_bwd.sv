// Backward index stream testbench

module tb_idx_bwd;

  import cur_pkg::*;

  localparam cfg_t Cfg = CfgTraining;
  localparam int unsigned Jobs = Cfg.jobs;
  localparam int unsigned Watchdog = 2_000_000;

  // One backward job as the offsets unit would deliver it
  class job_c;
    int                    serial;
    int                    slot;
    desc_t                 desc;
    int                    bags;        // bags before the END entry
    status_e               end_status;
    int                    end_bag;
    longint unsigned       first;       // first index position of the job
    int                    start [];    // position of each bag, from first
    int                    len   [];
    longint unsigned       index [];    // by position from first
    logic            [31:0] weight[];
    bit                    index_fail [][];
    bit                    weight_fail[][];
    bit                    count_fail [][];
    int                    err_pct;
  endclass

  // One walk over a bag, as the design must read it
  class pass_c;
    job_c job;
    int   bag;
    bit   count;
  endclass

  // One expected beat of a stream
  typedef struct {
    longint unsigned addr;
    pass_c           pass;
  } beat_exp_t;

  // One beat waiting for its response
  typedef struct {
    longint unsigned addr;
    pass_c           pass;
    bit              last;
    longint          due;
  } beat_due_t;

  logic                                     clk;
  logic                                     rst_n;
  job_t              [Jobs-1:0]             job_table;
  logic                                     bag_valid;
  logic                                     bag_ready;
  bag_t                                     bag;
  logic              [     1:0]             ar_valid;
  logic              [     1:0]             ar_ready;
  idx_ax_t           [     1:0]             ar;
  logic              [     1:0]             busy;
  logic              [     1:0]             r_valid;
  idx_r_t                                   r;
  logic                                     bwd_valid;
  logic                                     bwd_ready;
  bwd_t                                     bwd;

  cur_idx_bwd #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .job_table_i(job_table),
      .bag_valid_i(bag_valid),
      .bag_ready_o(bag_ready),
      .bag_i      (bag),
      .ar_valid_o (ar_valid),
      .ar_ready_i (ar_ready),
      .ar_o       (ar),
      .busy_o     (busy),
      .r_valid_i  (r_valid),
      .r_i        (r),
      .bwd_valid_o(bwd_valid),
      .bwd_ready_i(bwd_ready),
      .bwd_o      (bwd)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Settings of the run
  int     job_count;
  int     perf;
  int     ready_pct;
  int     ar_ready_pct;
  int     r_idle_pct;
  int     latency_min;
  int     latency_max;
  longint cycle;
  int     errors;

  // Sparse memory of the index port
  logic   [7:0] mem          [longint unsigned];

  function automatic logic [7:0] mem_byte(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return addr[7:0] ^ addr[15:8] ^ 8'h5A;
  endfunction

  function automatic void mem_write(longint unsigned addr, int bytes, longint unsigned value);
    for (int k = 0; k < bytes; k++) mem[addr+k] = value[8*k+:8];
  endfunction

  // Jobs, in the order of their bags and entries
  job_c      jobs        [$];
  job_c      slot_job    [Jobs];
  bit        slot_busy   [Jobs];
  beat_exp_t expected    [2][$];
  beat_due_t due         [2][$];
  longint    last_due    [2];

  function automatic int elem_bytes(job_c job, int stream);
    return (stream == 0 && job.desc.index64) ? 8 : 4;
  endfunction

  function automatic longint unsigned stream_base(job_c job, int stream);
    return (stream == 0) ? job.desc.indices_addr : job.desc.weights_addr;
  endfunction

  // Queue the beats that one pass must read on one stream
  task automatic expect_pass(pass_c pass, int stream);
    job_c            job;
    longint unsigned from;
    longint unsigned to;
    job  = pass.job;
    from = stream_base(job, stream) + (job.first + job.start[pass.bag]) * elem_bytes(job, stream);
    to   = from + job.len[pass.bag] * elem_bytes(job, stream) - 1;
    for (longint unsigned a = from & ~64'hF; a <= to; a += 16) begin
      beat_exp_t b;
      b.addr = a;
      b.pass = pass;
      expected[stream].push_back(b);
    end
  endtask

  // Build a random job
  function automatic job_c make_job(int serial);
    job_c            job;
    int              total;
    int              pick;
    longint unsigned values[4];
    job        = new();
    job.serial = serial;
    job.slot   = serial % Jobs;
    job.desc   = '0;
    job.desc.op = OpBackward;
    job.desc.index64 = $urandom_range(1, 0);
    job.desc.weights_en = $urandom_range(1, 0);
    job.desc.pad_en = $urandom_range(3, 0) != 0;
    pick = $urandom_range(2, 0);
    job.desc.pool = (pick == 0) ? PoolSum : (pick == 1) ? PoolMean : PoolWeighted;
    if (job.desc.pool == PoolWeighted) job.desc.weights_en = 1'b1;
    if (perf != 0) begin
      job.desc.index64    = 1'b0;
      job.desc.weights_en = 1'b0;
      job.desc.pad_en     = 1'b0;
      job.desc.pool       = (perf == 2) ? PoolMean : PoolSum;
    end

    // Place the arrays, sometimes just below a carry into the high half
    job.desc.indices_addr = {32'((serial + 1) << 8), 32'($urandom) & ~32'h7};
    job.desc.weights_addr = {32'(((serial + 1) << 8) + 128), 32'($urandom) & ~32'h3};
    if ($urandom_range(3, 0) == 0) job.desc.indices_addr[31:0] = 32'hFFFF_F000 - 8 * $urandom_range(64, 0);
    if ($urandom_range(3, 0) == 0) job.desc.weights_addr[31:0] = 32'hFFFF_F800 - 4 * $urandom_range(64, 0);
    job.first = $urandom_range(3, 0) == 0 ? longint'($urandom_range(1 << 20, 0)) * 512 : $urandom_range(5000, 0);

    // Size the bags: mostly short, some past a burst and a page
    job.bags = (perf != 0) ? 16 : $urandom_range(12, 0);
    job.start = new[job.bags];
    job.len = new[job.bags];
    total = 0;
    for (int b = 0; b < job.bags; b++) begin
      job.start[b] = total;
      pick = $urandom_range(9, 0);
      if (perf != 0) job.len[b] = 256;
      else if (pick == 0) job.len[b] = 0;
      else if (pick == 1) job.len[b] = $urandom_range(1200, 100);
      else job.len[b] = $urandom_range(40, 1);
      total += job.len[b];
    end
    job.end_status = StatusOk;
    job.end_bag    = job.bags;
    if (perf == 0 && $urandom_range(4, 0) == 0) begin
      status_e codes[4] = '{StatusOffsetOrder, StatusBagTooLong, StatusReadError, StatusAborted};
      job.end_status = codes[$urandom_range(3, 0)];
      job.end_bag    = job.bags;
    end

    // Fill indices and weights; padding and repeated values are common
    values[0] = $urandom_range(1000, 0);
    values[1] = job.desc.index64 ? {$urandom, $urandom} : 64'($urandom);
    values[2] = job.desc.index64 ? 64'hFFFF_FFFF_FFFF_FFFF : 64'hFFFF_FFFF;
    values[3] = $urandom_range(7, 0);
    job.desc.pad_index = values[$urandom_range(3, 0)];
    job.index = new[total];
    job.weight = new[total];
    for (int q = 0; q < total; q++) begin
      job.index[q] = ($urandom_range(3, 0) == 0) ? values[$urandom_range(3, 0)] :
          (job.desc.index64 ? {$urandom, $urandom} : 64'($urandom));
      job.weight[q] = $urandom;
      mem_write(job.desc.indices_addr + (job.first + q) * elem_bytes(job, 0), elem_bytes(job, 0),
                job.index[q]);
      mem_write(job.desc.weights_addr + (job.first + q) * 4, 4, 64'(job.weight[q]));
    end
    job.index_fail  = new[job.bags];
    job.weight_fail = new[job.bags];
    job.count_fail  = new[job.bags];
    for (int b = 0; b < job.bags; b++) begin
      job.index_fail[b]  = new[job.len[b]];
      job.weight_fail[b] = new[job.len[b]];
      job.count_fail[b]  = new[job.len[b]];
    end
    job.err_pct = (perf != 0 || $urandom_range(2, 0) != 0) ? 0 : $urandom_range(8, 1);
    return job;
  endfunction

  // Drive the bag stream
  job_c feed_job;
  bit   bag_taken;
  int   feed_bag;
  int   feed_serial;

  task automatic next_bag();
    bag_valid = 1'b0;
    if (feed_job == null) begin
      if (feed_serial == job_count) return;
      if (slot_busy[feed_serial%Jobs]) return;
      feed_job = make_job(feed_serial);
      feed_serial++;
      feed_bag = 0;
      slot_busy[feed_job.slot] = 1'b1;
      slot_job[feed_job.slot]  = feed_job;
      job_table[feed_job.slot].desc = feed_job.desc;
      jobs.push_back(feed_job);
      return;
    end
    if (perf == 0 && $urandom_range(3, 0) == 0) return;
    bag = '0;
    bag.job = JobW'(feed_job.slot);
    if (feed_bag < feed_job.bags) begin
      pass_c pass;
      bag.bag   = BagW'(feed_bag);
      bag.start = PosW'(feed_job.first + feed_job.start[feed_bag]);
      bag.len   = LenW'(feed_job.len[feed_bag]);
      if (feed_job.len[feed_bag] != 0) begin
        if (feed_job.desc.pool == PoolMean) begin
          pass = new();
          pass.job = feed_job;
          pass.bag = feed_bag;
          pass.count = 1'b1;
          expect_pass(pass, 0);
        end
        pass = new();
        pass.job = feed_job;
        pass.bag = feed_bag;
        pass.count = 1'b0;
        expect_pass(pass, 0);
        if (feed_job.desc.weights_en) expect_pass(pass, 1);
      end
    end else begin
      bag.last   = 1'b1;
      bag.bag    = BagW'(feed_job.end_bag);
      bag.status = feed_job.end_status;
    end
    bag_valid = 1'b1;
  endtask

  // Check each read burst against the beats the passes need
  task automatic take_ar(int stream);
    idx_ax_t a;
    int      lat;
    a = ar[stream];
    if (a.id != ((stream == 0) ? IdxIdIndices : IdxIdWeights) || a.size != 3'd4
        || a.burst != AxiBurstIncr || a.addr[3:0] != 4'h0) begin
      $error("[%0d] stream %0d: bad burst id %0d size %0d burst %0d addr %h", cycle, stream, a.id,
             a.size, a.burst, a.addr);
      errors++;
    end
    if ((a.addr & 64'hFFF) + (64'(a.len) + 1) * 16 > 64'h1000) begin
      $error("[%0d] stream %0d: burst at %h of %0d beats crosses 4 KB", cycle, stream, a.addr,
             a.len + 1);
      errors++;
    end
    lat = $urandom_range(latency_max, latency_min);
    for (int k = 0; k <= a.len; k++) begin
      beat_exp_t e;
      beat_due_t d;
      if (expected[stream].size() == 0) begin
        $error("[%0d] stream %0d: read of %h not needed", cycle, stream, a.addr + 16 * k);
        errors++;
        continue;
      end
      e = expected[stream].pop_front();
      if (e.addr != a.addr + 16 * k) begin
        $error("[%0d] stream %0d: read of %h, expected %h", cycle, stream, a.addr + 16 * k, e.addr);
        errors++;
      end
      d.addr = a.addr + 16 * k;
      d.pass = e.pass;
      d.last = (k == a.len);
      d.due  = cycle + lat;
      if (d.due < last_due[stream]) d.due = last_due[stream];
      last_due[stream] = d.due;
      due[stream].push_back(d);
    end
  endtask

  // Mark the positions of a failed beat in its pass
  task automatic mark_fail(beat_due_t d, int stream);
    job_c            job;
    longint unsigned elem;
    job = d.pass.job;
    for (int p = 0; p < job.len[d.pass.bag]; p++) begin
      elem = stream_base(job, stream) + (job.first + job.start[d.pass.bag] + p) *
          elem_bytes(job, stream);
      if ((elem & ~64'hF) == d.addr) begin
        if (d.pass.count) job.count_fail[d.pass.bag][p] = 1'b1;
        else if (stream == 0) job.index_fail[d.pass.bag][p] = 1'b1;
        else job.weight_fail[d.pass.bag][p] = 1'b1;
      end
    end
  endtask

  // Answer one beat of a stream whose head is due
  task automatic drive_r();
    int        ready[$];
    int        stream;
    beat_due_t d;
    r_valid = '0;
    r       = '0;
    for (int s = 0; s < 2; s++) begin
      if (due[s].size() != 0 && due[s][0].due <= cycle) ready.push_back(s);
    end
    if (ready.size() == 0 || $urandom_range(99, 0) < r_idle_pct) return;
    stream = ready[$urandom_range(ready.size() - 1, 0)];
    d = due[stream].pop_front();
    r.id = (stream == 0) ? IdxIdIndices : IdxIdWeights;
    r.last = d.last;
    for (int k = 0; k < 16; k++) r.data[8*k+:8] = mem_byte(d.addr + k);
    if ($urandom_range(99, 0) < d.pass.job.err_pct) begin
      r.resp = $urandom_range(1, 0) ? AxiRespSlverr : AxiRespDecerr;
      if ($urandom_range(1, 0)) r.data = {$urandom, $urandom, $urandom, $urandom};
      mark_fail(d, stream);
    end
    r_valid[stream] = 1'b1;
  endtask

  // Follow the expected entries
  int     check_job;
  int     check_bag;
  int     check_pos;
  int     bag_count;
  int     first_count_fail;
  longint positions;
  longint first_out;
  longint last_out;

  function automatic bit is_padding(job_c job, longint unsigned index);
    return job.desc.pad_en && index == job.desc.pad_index;
  endfunction

  // Count the bag's positions that are not padding, a failed count read included
  task automatic count_bag(job_c job, int b);
    bag_count        = 0;
    first_count_fail = -1;
    for (int p = 0; p < job.len[b]; p++) begin
      if (job.count_fail[b][p] || !is_padding(job, job.index[job.start[b]+p])) bag_count++;
      if (job.count_fail[b][p] && first_count_fail < 0) first_count_fail = p;
    end
  endtask

  task automatic check_entry();
    job_c            job;
    bwd_kind_e       kind;
    int              count;
    bit              err;
    longint unsigned index;
    logic     [31:0] weight;
    int              q;
    bit              bad;
    if (check_job >= jobs.size()) begin
      $error("[%0d] entry after the last job: kind %0d bag %0d", cycle, bwd.kind, bwd.bag);
      errors++;
      return;
    end
    job = jobs[check_job];
    bad = (bwd.job !== JobW'(job.slot));
    if (check_bag < job.bags && job.len[check_bag] == 0) begin
      bad |= bwd.kind !== BwdEmpty || bwd.bag !== BagW'(check_bag);
      if (bad) $error("[%0d] job %0d: expected empty bag %0d, got kind %0d bag %0d", cycle,
                      job.serial, check_bag, bwd.kind, bwd.bag);
      check_bag++;
    end else if (check_bag < job.bags) begin
      if (check_pos == 0 && job.desc.pool == PoolMean) count_bag(job, check_bag);
      q      = job.start[check_bag] + check_pos;
      err    = job.index_fail[check_bag][check_pos] || job.weight_fail[check_bag][check_pos]
          || (job.desc.pool == PoolMean && check_pos == first_count_fail);
      count  = (job.desc.pool == PoolMean) ? bag_count : 0;
      index  = job.index[q];
      weight = job.desc.weights_en ? job.weight[q] : 32'h0;
      bad |= bwd.kind !== BwdIndex || bwd.bag !== BagW'(check_bag) || bwd.pos !== 32'(check_pos)
          || bwd.bag_last !== (check_pos == job.len[check_bag] - 1) || bwd.err !== err
          || bwd.count !== LenW'(count);
      if (!err) bad |= bwd.index !== index || bwd.weight !== weight;
      if (bad) begin
        $error("[%0d] job %0d bag %0d pos %0d: expected err %0d count %0d index %h weight %h",
               cycle, job.serial, check_bag, check_pos, err, count, index, weight);
        $display("  got kind %0d bag %0d pos %0d last %0d err %0d count %0d index %h weight %h",
                 bwd.kind, bwd.bag, bwd.pos, bwd.bag_last, bwd.err, bwd.count, bwd.index,
                 bwd.weight);
      end
      if (first_out < 0) first_out = cycle;
      last_out = cycle;
      positions++;
      check_pos++;
      if (check_pos == job.len[check_bag]) begin
        check_pos = 0;
        check_bag++;
      end
    end else begin
      bad |= bwd.kind !== BwdEnd || bwd.bag !== BagW'(job.end_bag) || bwd.status !== job.end_status;
      if (bad) $error("[%0d] job %0d: expected END bag %0d status %0h, got kind %0d bag %0d status %0h",
                      cycle, job.serial, job.end_bag, job.end_status, bwd.kind, bwd.bag, bwd.status);
      slot_busy[job.slot] = 1'b0;
      $display("[%0d] job %0d done: %0d bags, %0s%0s%0s pooling, %0d%% read errors", cycle,
               job.serial, job.bags, job.desc.index64 ? "64-bit, " : "32-bit, ",
               job.desc.weights_en ? "weights, " : "",
               job.desc.pool == PoolMean ? "mean" : job.desc.pool == PoolSum ? "sum" : "weighted",
               job.err_pct);
      check_job++;
      check_bag = 0;
      check_pos = 0;
    end
    if (bad) errors++;
  endtask

  // Sample handshakes at the clock edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if ($isunknown({bag_ready, ar_valid, bwd_valid, busy})) begin
        $error("[%0d] handshake signal unknown", cycle);
        errors++;
      end
      if (bag_valid && bag_ready) begin
        bag_taken = 1'b1;
        if (bag.last) feed_job = null;
        else feed_bag++;
      end
      for (int s = 0; s < 2; s++) begin
        if (ar_valid[s] && ar_ready[s]) take_ar(s);
      end
      if (bwd_valid && bwd_ready) check_entry();
    end
  end

  // Drive inputs between edges
  always @(negedge clk) begin
    if (rst_n) begin
      if (!bag_valid || bag_taken) next_bag();
      bag_taken = 1'b0;
      for (int s = 0; s < 2; s++) ar_ready[s] = $urandom_range(99, 0) < ar_ready_pct;
      bwd_ready = $urandom_range(99, 0) < ready_pct;
      drive_r();
    end
  end

  initial begin
    longint start_cycle;
    real    rate;
    if (!$value$plusargs("jobs=%d", job_count)) job_count = 40;
    if (!$value$plusargs("perf=%d", perf)) perf = 0;
    ready_pct    = (perf != 0) ? 100 : 80;
    ar_ready_pct = (perf != 0) ? 100 : 70;
    r_idle_pct   = (perf != 0) ? 0 : 20;
    latency_min  = (perf != 0) ? 40 : 2;
    latency_max  = (perf != 0) ? 40 : 200;
    if ($value$plusargs("latency=%d", latency_min)) latency_max = latency_min;
    if (perf != 0) job_count = 1;
    errors    = 0;
    cycle     = 0;
    check_job = 0;
    check_bag = 0;
    check_pos = 0;
    positions = 0;
    first_out = -1;
    last_out  = 0;
    feed_job  = null;
    bag_taken = 1'b0;
    feed_serial = 0;
    job_table = '0;
    bag_valid = 1'b0;
    bag       = '0;
    ar_ready  = '0;
    r_valid   = '0;
    r         = '0;
    bwd_ready = 1'b0;
    last_due  = '{0, 0};
    for (int j = 0; j < Jobs; j++) slot_busy[j] = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    $display("idx_bwd test: %0d jobs%s", job_count,
             perf == 1 ? ", rate of sum pooling" : perf == 2 ? ", rate of mean pooling" : "");
    start_cycle = cycle;
    while (check_job < job_count && cycle - start_cycle < Watchdog) @(posedge clk);
    if (check_job < job_count) begin
      $error("watchdog: %0d of %0d jobs done, at bag %0d position %0d", check_job, job_count,
             check_bag, check_pos);
      errors++;
    end
    repeat (20) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      if (expected[s].size() != 0 || due[s].size() != 0 || busy[s]) begin
        $error("stream %0d: %0d beats not read, %0d not answered at the end", s,
               expected[s].size(), due[s].size());
        errors++;
      end
    end
    if (positions != 0 && last_out > first_out) begin
      rate = real'(positions) / real'(last_out - first_out + 1);
      $display("positions: %0d in %0d cycles, %0.3f a cycle", positions, last_out - first_out + 1,
               rate);
      if (perf == 1 && rate < 0.9) begin
        $error("rate %0.3f below 0.9 positions a cycle", rate);
        errors++;
      end
    end
    if (errors == 0) $display("PASS: idx_bwd unit test");
    else $error("FAIL: idx_bwd unit test, %0d errors", errors);
    $finish;
  end

endmodule
