// Merge unit testbench

module tb_merge #(
    parameter int unsigned Reducers = 4,
    parameter int unsigned Lanes    = 8
);

  import cur_pkg::*;

  localparam cfg_t Cfg = '{
      ports: 1,
      reducers: Reducers,
      lanes: Lanes,
      reads: 32,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 32768,
      window: 256,
      jobs: 4,
      idx_blocks: 256,
      idx_unslotted: 32,
      cache_lines: 0,
      training: 1'b0
  };
  localparam int unsigned R = Cfg.reducers;
  localparam int unsigned L = Cfg.lanes;
  localparam int unsigned LineBits = L * FpW;
  localparam int unsigned Blocks = merge_blocks(Cfg);
  localparam int unsigned Watchdog = 20_000_000;

  // Partial of one chunk, or a pairwise combination of partials
  class partial_c;
    bit          empty;
    logic [31:0] value [];
  endclass

  // One window entry as split would admit it
  class entry_c;
    adm_kind_e kind;
    int        job;
    int        slot;
    int        bag;
    int        chunk;
    int        chunks;
    status_e   status;
    int        error_pos;
    bit        skip;
    bit        late;
    bit        gate;
    int        count;
    bit        zeroed;
    partial_c  part;
    int        win;
  endclass

  // Expected pooled line or job end token
  typedef struct {
    bit                  token;
    int                  serial;
    int                  job;
    int                  bag;
    int                  line;
    bit                  last;
    bit                  zeroed;
    int                  count;
    status_e             status;
    int                  error_bag;
    int                  error_pos;
    int                  bags;
    logic [LineBits-1:0] data;
  } expect_t;

  logic                                 clk;
  logic                                 rst_n;

  job_t    [Cfg.jobs-1:0]               job_table;
  logic                                 adm_valid;
  logic                                 adm_ready;
  adm_t                                 adm;
  logic                                 skip_valid;
  logic                                 skip_ready;
  logic    [    WinW-1:0]               skip_win;
  logic    [       R-1:0]               drain_valid;
  logic    [       R-1:0]               drain_ready;
  drain_t  [       R-1:0]               drain;
  logic    [       R-1:0][LineBits-1:0] drain_data;
  logic                                 win_free;
  logic    [        15:0]               blocks_freed;
  logic                                 pooled_valid;
  logic                                 pooled_ready;
  pooled_t                              pooled;
  logic    [LineBits-1:0]               pooled_data;

  cur_merge #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .job_table_i   (job_table),
      .adm_valid_i   (adm_valid),
      .adm_ready_o   (adm_ready),
      .adm_i         (adm),
      .skip_valid_i  (skip_valid),
      .skip_ready_o  (skip_ready),
      .skip_win_i    (skip_win),
      .drain_valid_i (drain_valid),
      .drain_ready_o (drain_ready),
      .drain_i       (drain),
      .drain_data_i  (drain_data),
      .win_free_o    (win_free),
      .blocks_freed_o(blocks_freed),
      .pooled_valid_o(pooled_valid),
      .pooled_ready_i(pooled_ready),
      .pooled_o      (pooled),
      .pooled_data_o (pooled_data)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Testbench state
  entry_c  admit_queue      [$];
  entry_c  by_win           [int];
  int      pool             [$];
  expect_t expected         [$];
  int      window_credit;
  int      block_credit;
  int      errors;
  int      lines_seen;
  int      tokens_seen;
  longint  cycle;
  int      ready_percent;
  bit      hold_output;
  int      job_serial;
  int      min_block_credit;
  int      undrained        [int];
  int      win;
  longint  last_drain;
  longint  first_output;
  bit      gate_open;
  int      full_count;

  // Job slot settings: dimension, pooling and log2 C
  int      slot_dim         [4] = '{40, 3, 1024, 8};
  int      slot_log2c       [4] = '{4, 12, 8, 4};
  pool_e   slot_pool        [4] = '{PoolSum, PoolMax, PoolSum, PoolSum};

  function automatic int lines_of(int slot);
    return (slot_dim[slot] + L - 1) / L;
  endfunction

  function automatic int blocks_of(int slot);
    return (lines_of(slot) + 3) / 4;
  endfunction

  // FP32 arithmetic of the specification, written apart from the design
  function automatic bit is_nan(logic [31:0] x);
    return x[30:23] == 8'hFF && x[22:0] != 0;
  endfunction

  function automatic logic [31:0] fp_add(logic [31:0] a, logic [31:0] b);
    real         exact;
    logic [31:0] y;
    if (is_nan(a) || is_nan(b)) return 32'h7FC0_0000;
    // A binary64 sum of two binary32 values rounds once more without error
    exact = real'($bitstoshortreal(a)) + real'($bitstoshortreal(b));
    y = $shortrealtobits(shortreal'(exact));
    if (is_nan(y)) return 32'h7FC0_0000;
    if (y[30:0] == 0) y = (a == 32'h8000_0000 && b == 32'h8000_0000) ? 32'h8000_0000 : 32'h0;
    return y;
  endfunction

  function automatic logic [31:0] fp_max(logic [31:0] a, logic [31:0] b);
    if (is_nan(a) || is_nan(b)) return 32'h7FC0_0000;
    if (a[30:0] == 0 && b[30:0] == 0) return (a[31] && b[31]) ? a : 32'h0;
    return ($bitstoshortreal(a) >= $bitstoshortreal(b)) ? a : b;
  endfunction

  function automatic partial_c combine(partial_c left, partial_c right, bit use_max);
    partial_c result;
    if (left.empty) return right;
    if (right.empty) return left;
    result = new();
    result.empty = 0;
    result.value = new[left.value.size()];
    foreach (result.value[i]) begin
      result.value[i] = use_max ? fp_max(left.value[i], right.value[i]) :
          fp_add(left.value[i], right.value[i]);
    end
    return result;
  endfunction

  // Pairwise tree, one level at a time, odd node carried up
  function automatic partial_c tree(partial_c level[$], bit use_max);
    partial_c next[$];
    if (level.size() == 1) return level[0];
    for (int i = 0; i < level.size(); i += 2) begin
      if (i + 1 < level.size()) next.push_back(combine(level[i], level[i+1], use_max));
      else next.push_back(level[i]);
    end
    return tree(next, use_max);
  endfunction

  // Random FP32 values over a spread of exponents, so the order of adds shows
  function automatic logic [31:0] random_value();
    logic [31:0] v;
    v[31] = $urandom_range(0, 1);
    v[30:23] = 8'($urandom_range(110, 140));
    v[22:0] = 23'($urandom);
    if ($urandom_range(0, 99) == 0) v = 32'h7F80_0001;
    if ($urandom_range(0, 199) == 0) v = {v[31], 8'h00, 23'($urandom)};
    return v;
  endfunction

  function automatic partial_c random_partial(int slot, bit empty);
    partial_c p;
    p = new();
    p.empty = empty;
    if (!empty) begin
      p.value = new[lines_of(slot) * L];
      foreach (p.value[i]) p.value[i] = (i < slot_dim[slot]) ? random_value() : 32'h0;
    end
    return p;
  endfunction

  partial_c shared_empty;

  function automatic entry_c new_entry(adm_kind_e kind, int slot, int bag, int chunk, int chunks);
    entry_c e;
    e = new();
    e.kind = kind;
    e.job = job_serial;
    e.slot = slot;
    e.bag = bag;
    e.chunk = chunk;
    e.chunks = chunks;
    e.status = StatusOk;
    e.error_pos = 0;
    e.skip = 0;
    e.late = 0;
    e.gate = 0;
    e.count = 0;
    e.zeroed = 0;
    e.part = shared_empty;
    return e;
  endfunction

  // Queue one bag of chunks given by their emptiness, and its expected lines
  task automatic add_bag(int slot, int bag, bit empties[$], bit release_it);
    partial_c parts  [$];
    partial_c root;
    int       count;
    bit       zeroed;
    entry_c   e;
    expect_t  x;
    count  = 0;
    zeroed = 0;
    if (empties.size() == 0) begin
      admit_queue.push_back(new_entry(AdmEmpty, slot, bag, 0, 0));
      root = shared_empty;
    end else begin
      foreach (empties[c]) begin
        e = new_entry(AdmChunk, slot, bag, c, empties.size());
        undrained[job_serial] = undrained.exists(job_serial) ? undrained[job_serial] + 1 : 1;
        e.part = empties[c] ? shared_empty : random_partial(slot, 0);
        e.count = empties[c] ? 0 : (full_count != 0 ? full_count : $urandom_range(1, 16));
        e.zeroed = ($urandom_range(0, 19) == 0);
        count += e.count;
        zeroed |= e.zeroed;
        parts.push_back(e.part);
        admit_queue.push_back(e);
      end
      root = tree(parts, slot_pool[slot] == PoolMax);
    end
    if (!release_it) return;
    for (int line = 0; line < lines_of(slot); line++) begin
      x = '{default: 0};
      x.job = slot;
      x.bag = bag;
      x.line = line;
      x.last = (line == lines_of(slot) - 1);
      x.zeroed = zeroed;
      x.count = count;
      x.status = StatusOk;
      for (int lane = 0; lane < L; lane++) begin
        x.data[lane*32+:32] = root.empty ? 32'h0 : root.value[line*L+lane];
      end
      expected.push_back(x);
    end
  endtask

  task automatic add_end(int slot, status_e status, int bag, int pos, status_e expect_status,
                         int expect_bag, int expect_pos, int bags, bit zeroed);
    entry_c  e;
    expect_t x;
    e = new_entry(AdmEnd, slot, bag, 0, 0);
    e.status = status;
    e.error_pos = pos;
    admit_queue.push_back(e);
    x = '{default: 0};
    x.token = 1;
    x.serial = job_serial;
    x.job = slot;
    x.status = expect_status;
    x.error_bag = expect_bag;
    x.error_pos = expect_pos;
    x.bags = bags;
    x.zeroed = zeroed;
    expected.push_back(x);
    job_serial++;
  endtask

  function automatic bit zeroed_so_far(int serial);
    bit z;
    z = 0;
    foreach (admit_queue[i]) begin
      if (admit_queue[i].job == serial && admit_queue[i].kind == AdmChunk)
        z |= admit_queue[i].zeroed;
    end
    return z;
  endfunction

  // Random job with bags of 0 to max_chunks chunks
  task automatic add_random_job(int slot, int bags, int max_chunks, int empty_percent);
    bit empties[$];
    for (int b = 0; b < bags; b++) begin
      empties = {};
      repeat ($urandom_range(
          0, max_chunks
      ))
      empties.push_back($urandom_range(0, 99) < empty_percent);
      add_bag(slot, b, empties, 1);
    end
    add_end(slot, StatusOk, bags, 0, StatusOk, 0, 0, bags, zeroed_so_far(job_serial));
  endtask

  // Split side: admissions in window order under window and block credit
  task automatic admit_all();
    entry_c e;
    while (admit_queue.size() != 0) begin
      e = admit_queue.pop_front();
      while (window_credit == 0 || (e.kind == AdmChunk && block_credit < blocks_of(
          e.slot
      ))) begin
        @(posedge clk);
      end
      window_credit--;
      if (e.kind == AdmChunk) block_credit -= blocks_of(e.slot);
      if (block_credit < min_block_credit) min_block_credit = block_credit;
      e.win = win;
      by_win[win] = e;
      adm_valid <= 1'b1;
      adm <= '{
          kind: e.kind,
          win: WinW'(win),
          job: JobW'(e.slot),
          bag: BagW'(e.bag),
          chunk: ChunkW'(e.chunk),
          chunks: ChunkW'(e.chunks),
          status: e.status,
          error_pos: 32'(e.error_pos)
      };
      do @(posedge clk); while (!adm_ready);
      adm_valid <= 1'b0;
      if (e.kind == AdmChunk) pool.push_back(win);
      win = (win + 1) % Cfg.window;
    end
  endtask

  // Skips go out one at a time from their own queue
  int skip_queue[$];

  task automatic skipper();
    int serial;
    forever begin
      @(posedge clk);
      skip_valid <= 1'b0;
      if (skip_queue.size() != 0) begin
        serial = skip_queue.pop_front();
        skip_valid <= 1'b1;
        skip_win   <= WinW'(skip_queue.pop_front());
        do @(posedge clk); while (!skip_ready);
        skip_valid <= 1'b0;
        undrained[serial]--;
      end
    end
  endtask

  // Reducer: takes any admitted chunk, so chunks finish out of order
  task automatic reducer(int r);
    int     pick;
    int     win;
    entry_c e;
    forever begin
      while (pool.size() == 0) @(posedge clk);
      pick = $urandom_range(0, pool.size() - 1);
      win  = pool[pick];
      pool.delete(pick);
      e = by_win[win];
      if (e.skip) begin
        repeat (e.late ? 300 : $urandom_range(0, 8)) @(posedge clk);
        skip_queue.push_back(e.job);
        skip_queue.push_back(win);
        continue;
      end
      repeat (e.late ? 400 + $urandom_range(0, 200) : $urandom_range(0, 12)) @(posedge clk);
      while (e.gate && !gate_open) @(posedge clk);
      for (int line = 0; line < (e.part.empty ? 1 : lines_of(e.slot)); line++) begin
        drain_valid[r] <= 1'b1;
        drain[r] <= '{
            win: WinW'(win),
            line: LineW'(line),
            last: e.part.empty || line == lines_of(e.slot) - 1,
            empty: e.part.empty,
            zeroed: e.zeroed,
            count: InChunkW'(e.count),
            status: e.status,
            error_pos: InChunkW'(e.error_pos)
        };
        for (int lane = 0; lane < L; lane++) begin
          drain_data[r][lane*32+:32] <= e.part.empty ? 32'hx : e.part.value[line*L+lane];
        end
        do @(posedge clk); while (!drain_ready[r]);
        drain_valid[r] <= 1'b0;
        drain_data[r]  <= 'x;
        repeat ($urandom_range(0, 1) * $urandom_range(0, 3)) @(posedge clk);
      end
      undrained[e.job]--;
      last_drain = cycle;
    end
  endtask

  // Credits, output checks and the cycle count
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (win_free) window_credit++;
      block_credit += int'(blocks_freed);
      pooled_ready <= !hold_output && ($urandom_range(0, 99) < ready_percent);
      if (pooled_valid && first_output < 0) first_output = cycle;
      if (pooled_valid && pooled_ready) check_output();
    end
  end

  task automatic check_output();
    expect_t x;
    bit      bad;
    if (expected.size() == 0) begin
      $error("unexpected output: job_end %0d bag %0d", pooled.job_end, pooled.bag);
      errors++;
      return;
    end
    x   = expected.pop_front();
    bad = 0;
    if (pooled.job_end != x.token || pooled.job != JobW'(x.job)) bad = 1;
    if (x.token) begin
      tokens_seen++;
      if (pooled.status != x.status || pooled.error_bag != BagW'(x.error_bag) ||
          pooled.error_pos != 32'(x.error_pos) || pooled.bags != BagW'(x.bags) ||
          pooled.zeroed != x.zeroed)
        bad = 1;
      // A job ends only after every one of its chunks is done
      if (undrained.exists(x.serial) && undrained[x.serial] != 0) begin
        $error("job end of job %0d with %0d chunks not done", x.serial, undrained[x.serial]);
        errors++;
      end
    end else begin
      lines_seen++;
      if (pooled.bag != BagW'(x.bag) || pooled.line != LineW'(x.line) || pooled.last != x.last ||
          pooled.zeroed != x.zeroed || pooled.count != LenW'(x.count) ||
          pooled_data !== x.data)
        bad = 1;
    end
    if (bad) begin
      errors++;
      if (errors < 10) begin
        $error("mismatch: expected token %0d job %0d bag %0d line %0d status %0h bags %0d",
               x.token, x.job, x.bag, x.line, x.status, x.bags);
        $display("  got token %0d job %0d bag %0d line %0d status %0h bags %0d err %0d/%0d z%0d",
                 pooled.job_end, pooled.job, pooled.bag, pooled.line, pooled.status, pooled.bags,
                 pooled.error_bag, pooled.error_pos, pooled.zeroed);
        $display("  data exp %h\n  data got %h", x.data, pooled_data);
      end
    end
  endtask

  // Wait for every expected output and every credit
  task automatic finish_phase(string name);
    longint start;
    start = cycle;
    while (expected.size() != 0 || window_credit != Cfg.window || block_credit != Blocks ||
           pool.size() != 0) begin
      @(posedge clk);
      if (cycle - start > Watchdog) begin
        $error("%s: watchdog, %0d outputs pending, credits %0d window %0d blocks", name,
               expected.size(), window_credit, block_credit);
        $finish;
      end
    end
    repeat (20) @(posedge clk);
    $display("[%0d] %s done: %0d lines, %0d tokens, %0d errors so far", cycle, name, lines_seen,
             tokens_seen, errors);
  endtask

  task automatic run_phase(string name);
    fork
      admit_all();
    join_none
    finish_phase(name);
  endtask

  // Phases
  task automatic phase_out_of_order();
    add_random_job(0, 40, 12, 20);
    add_random_job(1, 30, 9, 10);
    add_random_job(0, 20, 3, 50);
    run_phase("out-of-order completion");
  endtask

  task automatic phase_empty_patterns();
    bit p[$][$];
    p = '{
        '{0, 1, 1, 0},
        '{1, 0},
        '{0, 1},
        '{1, 1},
        '{1},
        '{0},
        '{1, 1, 1},
        '{0, 1, 0},
        '{1, 0, 0, 1, 1},
        '{0, 1, 1, 1, 1, 0},
        '{1, 1, 1, 0},
        '{0, 0, 0, 0, 0, 1, 1}
    };
    foreach (p[b]) add_bag(0, b, p[b], 1);
    add_bag(0, p.size(), {}, 1);
    add_end(0, StatusOk, p.size() + 1, 0, StatusOk, 0, 0, p.size() + 1, zeroed_so_far(job_serial));
    foreach (p[b]) add_bag(1, b, p[b], 1);
    add_end(1, StatusOk, p.size(), 0, StatusOk, 0, 0, p.size(), zeroed_so_far(job_serial));
    run_phase("empty partial patterns");
  endtask

  // Error chunk in bag 4, later chunks finish late and some are skipped
  task automatic phase_abort();
    bit     empties[$];
    entry_c e;
    int     first;
    bit     z;
    for (int b = 0; b < 4; b++) begin
      empties = '{0, 0, 1};
      add_bag(0, b, empties, 1);
    end
    z = zeroed_so_far(job_serial);
    first = admit_queue.size();
    add_bag(0, 4, '{0, 0, 0, 0}, 0);
    e = admit_queue[first+2];
    e.status = StatusOutOfRange;
    e.error_pos = 7;
    admit_queue[first].late = 1;
    admit_queue[first+3].late = 1;
    add_bag(0, 5, '{0, 0, 1}, 0);
    admit_queue[first+4].late = 1;
    admit_queue[first+5].skip = 1;
    admit_queue[first+6].skip = 1;
    admit_queue[first+6].late = 1;
    add_bag(0, 6, {}, 0);
    add_end(0, StatusOutOfRange, 4, 7, StatusOutOfRange, 4, 2 * 16 + 7, 4, z);

    // Software abort inside a bag that is not fully admitted
    add_bag(1, 0, '{0, 1}, 1);
    add_bag(1, 1, '{0}, 1);
    z = zeroed_so_far(job_serial);
    first = admit_queue.size();
    add_bag(1, 2, '{0, 0, 0, 0, 0}, 0);
    admit_queue.delete(first + 2);
    admit_queue.delete(first + 2);
    admit_queue.delete(first + 2);
    undrained[job_serial] -= 3;
    admit_queue[first].late = 1;
    add_end(1, StatusAborted, 2, 0, StatusAborted, 2, 0, 2, z);

    add_random_job(0, 10, 5, 20);
    run_phase("abort and discard");
  endtask

  // Large partials with the output stopped until the buffer is full
  task automatic phase_backpressure();
    hold_output = 1;
    add_random_job(2, 60, 3, 10);
    fork
      admit_all();
    join_none
    while (block_credit >= blocks_of(2) || pool.size() != 0) @(posedge clk);
    repeat (300) @(posedge clk);
    if (!pooled_valid) begin
      $error("no output waiting with the buffer full");
      errors++;
    end
    $display("[%0d] buffer full: %0d block credits left", cycle, block_credit);
    hold_output   = 0;
    ready_percent = 30;
    finish_phase("backpressure with a full buffer");
    ready_percent = 80;
  endtask

  // One bag deep enough to fill the stack, mostly with empty partials
  task automatic phase_deep(int log2_chunks);
    bit empties[$];
    int chunks;
    chunks = 1 << log2_chunks;
    for (int c = 0; c < chunks; c++)
      empties.push_back(($urandom_range(0, 99) < 90) && c != chunks - 2);
    add_bag(3, 0, empties, 1);
    empties = {};
    for (int c = 0; c < 45; c++) empties.push_back($urandom_range(0, 3) == 0);
    add_bag(3, 1, empties, 1);
    add_end(3, StatusOk, 2, 0, StatusOk, 0, 0, 2, zeroed_so_far(job_serial));
    run_phase($sformatf("stack depth, %0d chunks", chunks));
  endtask

  // One bag of the maximum length: every chunk holds C indices and a partial
  task automatic phase_full_bag(int log2_chunks);
    bit     empties[$];
    longint start;
    for (int c = 0; c < (1 << log2_chunks); c++) empties.push_back(1'b0);
    full_count = 1 << slot_log2c[3];
    start = cycle;
    $display("[%0d] full bag: %0d chunks of %0d indices", cycle, empties.size(), full_count);
    add_bag(3, 0, empties, 1);
    add_end(3, StatusOk, 1, 0, StatusOk, 0, 0, 1, zeroed_so_far(job_serial));
    run_phase($sformatf("full bag, %0d indices", empties.size() * full_count));
    $display("[%0d] full bag took %0d cycles", cycle, cycle - start);
    full_count = 0;
  endtask

  // Idle engine: cycles from the last drain line to the first pooled line
  task automatic phase_latency();
    repeat (50) @(posedge clk);
    first_output = -1;
    add_bag(0, 0, '{0}, 1);
    add_end(0, StatusOk, 1, 0, StatusOk, 0, 0, 1, zeroed_so_far(job_serial));
    run_phase("idle latency");
    $display("idle latency: %0d cycles from the last drain line to the first pooled line",
             first_output - last_drain);
  endtask

  // Merge rate: every chunk of a job drained ahead of its first, then timed to the job end
  task automatic phase_rate(real min_rate);
    bit     empties[$];
    int     chunks;
    int     first;
    int     serial;
    longint start;
    real    rate;
    slot_dim[3] = 4 * L;
    job_table[3].desc.dim = DimW'(slot_dim[3]);
    ready_percent = 100;
    serial = job_serial;
    first = admit_queue.size();
    chunks = 0;
    for (int b = 0; chunks < 190; b++) begin
      empties = {};
      repeat ($urandom_range(1, 10)) empties.push_back(1'b0);
      chunks += empties.size();
      add_bag(3, b, empties, 1);
      if (chunks >= 190)
        add_end(3, StatusOk, b + 1, 0, StatusOk, 0, 0, b + 1, zeroed_so_far(serial));
    end
    admit_queue[first].gate = 1;
    fork
      admit_all();
    join_none
    while (admit_queue.size() != 0 || pool.size() != 0 || undrained[serial] != 1) @(posedge clk);
    repeat (20) @(posedge clk);
    start = cycle;
    gate_open = 1;
    while (expected.size() != 0) @(posedge clk);
    rate = real'(chunks) / real'(cycle - start);
    $display("[%0d] merge rate: %0d chunks of %0d lines in %0d cycles, %0.3f chunks a cycle",
             cycle, chunks, lines_of(3), cycle - start, rate);
    if (rate < min_rate) begin
      $error("merge rate %0.3f below %0.3f chunks a cycle", rate, min_rate);
      errors++;
    end
    finish_phase("merge rate");
    gate_open = 0;
    ready_percent = 80;
    slot_dim[3] = 8;
    job_table[3].desc.dim = DimW'(slot_dim[3]);
  endtask

  // Deepest stack seen
  int max_sp;
  always @(posedge clk) begin
    if (rst_n && int'(dut.u_proc.sp_q) > max_sp) max_sp = int'(dut.u_proc.sp_q);
  end

  initial begin
    int deep;
    int full;
    int seed;
    if (!$value$plusargs("deep=%d", deep)) deep = 20;
    if (!$value$plusargs("full=%d", full)) full = 0;
    shared_empty = new();
    shared_empty.empty = 1;
    for (int j = 0; j < Cfg.jobs; j++) begin
      job_table[j] = '0;
      job_table[j].desc.dim = DimW'(slot_dim[j]);
      job_table[j].desc.pool = slot_pool[j];
      job_table[j].desc.log2_chunk = 4'(slot_log2c[j]);
    end
    adm_valid        = 1'b0;
    adm              = '0;
    skip_valid       = 1'b0;
    skip_win         = '0;
    drain_valid      = '0;
    drain            = '0;
    drain_data       = '0;
    pooled_ready     = 1'b0;
    window_credit    = Cfg.window;
    block_credit     = Blocks;
    min_block_credit = Blocks;
    ready_percent    = 80;
    hold_output      = 0;
    gate_open        = 0;
    full_count       = 0;
    errors           = 0;
    cycle            = 0;
    job_serial       = 0;
    win              = 0;
    rst_n            = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int r = 0; r < R; r++) begin
      fork
        automatic int rr = r;
        reducer(rr);
      join_none
    end
    fork
      skipper();
    join_none

    $display("merge test: %0d reducers, %0d lanes, %0d blocks", R, L, Blocks);
    if (full != 0) begin
      phase_full_bag(full);
      // Before its last chunk, a bag of 2^n chunks holds n - 1 stack entries and the carry
      if (max_sp != full - 1) begin
        $error("stack reached %0d entries, expected %0d", max_sp, full - 1);
        errors++;
      end
      $display("deepest stack %0d entries plus the carried partial", max_sp);
      if (errors == 0) $display("PASS: merge unit test");
      else $error("FAIL: merge unit test, %0d errors", errors);
      $finish;
    end
    phase_latency();
    phase_out_of_order();
    phase_empty_patterns();
    phase_abort();
    phase_backpressure();
    phase_rate(0.15);
    phase_deep(deep);
    if (max_sp < deep) begin
      $error("stack reached %0d entries, expected %0d", max_sp, deep);
      errors++;
    end
    $display("deepest stack %0d entries plus the carried partial", max_sp);
    if (errors == 0) $display("PASS: merge unit test");
    else $error("FAIL: merge unit test, %0d errors", errors);
    $finish;
  end

endmodule
