// Hot-row cache unit testbench

module tb_cache #(
    parameter int unsigned Lines = 256
);

  import cur_pkg::*;

  localparam cfg_t Cfg = (Lines == CfgLargest.cache_lines) ? CfgLargest
      : (Lines == CfgDefault.cache_lines) ? CfgDefault : CfgReduced;
  localparam int unsigned Sets = Cfg.cache_lines / CacheWays;
  localparam int unsigned Ids = 1 << RowIdW;
  localparam int unsigned PageLines = 4096 / RowBeatBytes;
  localparam longint ScenarioCycles = 600_000;
  localparam int unsigned SnoopSlack = 8;
  localparam int unsigned StarveCycles = 256;

  localparam int ExpectAny = 0;
  localparam int ExpectHit = 1;
  localparam int ExpectMiss = 2;

  // One row read of the reorder buffer
  typedef struct {
    int              id;
    longint unsigned line;
    int              len;
    bit              lookup;
    bit              alloc;
    logic [3:0]      attr;
    logic [2:0]      prot;
    int              expect_kind;
    bit              hold;
    int              force_resp;
    longint          accepted;
    bit              enabled;
    bit              to_memory;
    bit              hit;
    int              beats;
    longint          last_beat;
    bit              done;
    longint unsigned floor [PageLines];
  } read_t;

  // One burst at the memory, with the versions it read at AR
  typedef struct {
    int              id;
    longint unsigned line;
    int              len;
    longint unsigned version [PageLines];
    longint          ready;
    int              beat;
  } burst_t;

  // One written burst of the write port
  typedef struct {
    longint unsigned line;
    int              len;
    int              delay;
  } write_t;

  logic         clk;
  logic         rst_n;
  row_axi_req_t rob_req;
  cache_ar_t    rob_side;
  row_axi_rsp_t rob_rsp;
  row_axi_req_t mem_req;
  row_axi_rsp_t mem_rsp;
  cache_ctrl_t  ctrl;
  cache_cmd_t   cmd;
  cache_cnt_t   cnt;
  logic         snoop_valid;
  logic         snoop_ready;
  snoop_t       snoop;

  cur_cache #(
      .Cfg      (Cfg),
      .Port     (0),
      .axi_req_t(row_axi_req_t),
      .axi_rsp_t(row_axi_rsp_t)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .rob_req_i    (rob_req),
      .rob_ar_side_i(rob_side),
      .rob_rsp_o    (rob_rsp),
      .mem_req_o    (mem_req),
      .mem_rsp_i    (mem_rsp),
      .ctrl_i       (ctrl),
      .cmd_i        (cmd),
      .cnt_o        (cnt),
      .snoop_valid_i(snoop_valid),
      .snoop_ready_o(snoop_ready),
      .snoop_i      (snoop)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Scoreboard state
  longint          cycle;
  int              errors;
  read_t           reads         [$];
  int              read_of_id    [int];
  int              ar_queue      [$];
  burst_t          bursts        [$];
  row_r_t          sent          [int][$];
  int unsigned     line_ver      [longint unsigned];
  int unsigned     gen;
  longint unsigned line_floor    [longint unsigned];
  longint unsigned global_floor;
  bit              fetched       [longint unsigned][longint unsigned];
  write_t          write_queue   [$];
  longint unsigned written       [PageLines];
  bit              snoop_busy;
  bit              snoop_taken;
  longint          snoop_start;
  int              reset_count;
  longint          enable_seen;

  // Hit beats of one row after a marked event
  int              mark_read;
  longint          mark_cycle;
  longint unsigned mark_line;
  int              marked_beats;

  bit              mem_ar_waiting;
  row_ar_t         mem_ar_held;

  // Bus driver state
  bit              ar_taken;
  int              ar_handle;
  bit              mem_r_taken;
  longint unsigned mem_r_line;
  longint unsigned mem_r_version;

  // Stimulus knobs
  int              ar_gap_pct;
  int              mem_ar_ready_pct;
  int              mem_r_gap_pct;
  int              mem_lat_min;
  int              mem_lat_max;
  int              mem_err_pct;
  bit              mem_newest_first;

  // Counts since the last counter clear
  bit              counts_exact;
  longint          tb_lookups;
  longint          tb_hit_beats;
  longint          tb_rob_beats;
  longint          tb_mem_beats;

  // Counts of the running scenario
  string           scenario;
  longint          scenario_start;
  int              sc_errors;
  int              sc_reads;
  int              sc_beats;
  int              sc_hit_beats;
  int              sc_hit_reads;
  int              sc_mem_reads;
  int              sc_snoops;
  int              sc_snoop_latency;
  int              sc_mem_stall;
  int              sc_stale_fills;
  int              sc_hit_gap;
  int              mem_stall_run;

  // Report a failed check
  function automatic void fail(string message);
    $error("[%0d] %s: %s", cycle, scenario, message);
    errors++;
    sc_errors++;
  endfunction

  // Address regions, apart in the high tag bits; offsets keep set = offset mod Sets
  function automatic longint unsigned region(int r);
    return (64'(r + 1) << 36) | (64'(r & 1) << 57) | (64'(r & 2) << 45);
  endfunction

  function automatic longint unsigned version_of(longint unsigned line);
    return {gen, line_ver.exists(line) ? line_ver[line] : 32'd0};
  endfunction

  function automatic longint unsigned max64(longint unsigned a, longint unsigned b);
    return a > b ? a : b;
  endfunction

  // Memory content of a line at a version; error beats carry its complement
  function automatic logic [RowDataW-1:0] line_data(longint unsigned line,
                                                    longint unsigned version);
    logic [RowDataW-1:0] data;
    longint unsigned     mix;
    data[63:0] = line;
    data[127:64] = version;
    mix = line * 64'h9E37_79B9_7F4A_7C15 + version * 64'hC2B2_AE3D_27D4_EB4F;
    for (int k = 2; k < RowDataW / 64; k++) begin
      mix = (mix ^ (mix >> 29)) * 64'hBF58_476D_1CE4_E5B9 + 64'(k);
      data[64*k+:64] = mix;
    end
    return data;
  endfunction

  // Pick a free read ID, or -1
  function automatic int free_id();
    int start;
    start = $urandom_range(Ids - 1, 0);
    for (int k = 0; k < Ids; k++) begin
      if (!read_of_id.exists((start + k) % Ids)) return (start + k) % Ids;
    end
    return -1;
  endfunction

  // Queue a read for the AR driver; returns its handle
  function automatic int push_read(longint unsigned line, int len, int expect_kind = ExpectAny,
                                   bit lookup = 1'b1, bit alloc = 1'b1, int id = -1,
                                   bit hold = 1'b0, int force_resp = -1);
    read_t r;
    if (len < 0 || len >= PageLines || (line % PageLines) + len >= PageLines) begin
      $fatal(1, "testbench read at line %h, len %0d crosses 4 KB", line, len);
    end
    r.id = id;
    r.line = line;
    r.len = len;
    r.lookup = lookup;
    r.alloc = alloc && lookup;
    r.attr = 4'($urandom);
    r.prot = 3'($urandom);
    r.expect_kind = expect_kind;
    r.hold = hold;
    r.force_resp = force_resp;
    r.accepted = -1;
    r.enabled = 1'b0;
    r.to_memory = 1'b0;
    r.hit = 1'b0;
    r.beats = 0;
    r.done = 1'b0;
    reads.push_back(r);
    ar_queue.push_back(reads.size() - 1);
    return reads.size() - 1;
  endfunction

  // Drive the reorder buffer's AR; RREADY stays high as the reorder buffer keeps it
  always @(negedge clk) begin
    if (rst_n) begin
      if (rob_req.ar_valid && ar_taken) rob_req.ar_valid = 1'b0;
      ar_taken = 1'b0;
      if (!rob_req.ar_valid && ar_queue.size() != 0 && $urandom_range(99, 0) >= ar_gap_pct) begin
        int handle;
        int id;
        handle = ar_queue[0];
        id = reads[handle].id;
        if (id < 0) id = free_id();
        if (id >= 0 && !read_of_id.exists(id)) begin
          void'(ar_queue.pop_front());
          reads[handle].id = id;
          read_of_id[id] = handle;
          ar_handle = handle;
          rob_req.ar_valid = 1'b1;
          rob_req.ar.id = RowIdW'(id);
          rob_req.ar.addr = reads[handle].line << 6;
          rob_req.ar.len = 8'(reads[handle].len);
          rob_req.ar.size = 3'd6;
          rob_req.ar.burst = AxiBurstIncr;
          rob_req.ar.cache = reads[handle].attr;
          rob_req.ar.prot = reads[handle].prot;
          rob_side.lookup = reads[handle].lookup;
          rob_side.alloc = reads[handle].alloc;
        end
      end
    end
  end

  // Answer memory reads out of order across IDs, in order within one
  always @(negedge clk) begin
    if (rst_n) begin
      mem_rsp.ar_ready = $urandom_range(99, 0) < mem_ar_ready_pct;
      if (!mem_rsp.r_valid || mem_r_taken) begin
        int eligible[$];
        int seen_id[int];
        eligible.delete();
        seen_id.delete();
        mem_rsp.r_valid = 1'b0;
        if ($urandom_range(99, 0) >= mem_r_gap_pct) begin
          for (int k = 0; k < bursts.size(); k++) begin
            int  id;
            bit  held;
            id = bursts[k].id;
            held = read_of_id.exists(id) && reads[read_of_id[id]].hold;
            if (!seen_id.exists(id) && !held && bursts[k].ready <= cycle) eligible.push_back(k);
            seen_id[id] = 1;
          end
        end
        if (eligible.size() != 0) begin
          int              pick;
          int              resp;
          longint unsigned line;
          pick = mem_newest_first ? eligible[eligible.size()-1]
              : eligible[$urandom_range(eligible.size() - 1, 0)];
          line = bursts[pick].line + bursts[pick].beat;
          resp = AxiRespOkay;
          if (read_of_id.exists(bursts[pick].id) && reads[read_of_id[bursts[pick].id]].force_resp >= 0)
            resp = reads[read_of_id[bursts[pick].id]].force_resp;
          else if ($urandom_range(99, 0) < mem_err_pct)
            resp = $urandom_range(3, 0) == 0 ? AxiRespDecerr : AxiRespSlverr;
          mem_r_line = line;
          mem_r_version = bursts[pick].version[bursts[pick].beat];
          mem_rsp.r_valid = 1'b1;
          mem_rsp.r.id = RowIdW'(bursts[pick].id);
          mem_rsp.r.resp = 2'(resp);
          mem_rsp.r.last = bursts[pick].beat == bursts[pick].len;
          mem_rsp.r.data = line_data(line, mem_r_version);
          if (resp != AxiRespOkay) mem_rsp.r.data = ~mem_rsp.r.data;
          bursts[pick].beat++;
          if (bursts[pick].beat > bursts[pick].len) bursts.delete(pick);
        end
      end
      mem_r_taken = 1'b0;
    end
  end

  // Present written bursts to the snoop port, one at a time, each after its write has landed
  initial begin
    snoop_busy = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && write_queue.size() != 0) begin
        write_t w;
        int     epoch;
        w = write_queue.pop_front();
        epoch = reset_count;
        snoop_busy = 1'b1;
        for (int k = 0; k <= w.len; k++) begin
          longint unsigned line;
          line = w.line + k;
          line_ver[line] = (line_ver.exists(line) ? line_ver[line] : 0) + 1;
          written[k] = version_of(line);
        end
        repeat (w.delay) @(negedge clk);
        if (epoch == reset_count) begin
          snoop_taken = 1'b0;
          snoop_valid = 1'b1;
          snoop.line = (AddrW - 6)'(w.line);
          snoop.len = 8'(w.len);
          snoop_start = cycle;
          while (!snoop_taken && epoch == reset_count) @(negedge clk);
          snoop_valid = 1'b0;
        end
        snoop_busy = 1'b0;
      end
    end
  end

  // Check a beat served from the data RAM
  function automatic void check_hit_beat(int handle, int beat);
    longint unsigned line;
    longint unsigned version;
    line = reads[handle].line + beat;
    version = rob_rsp.r.data[127:64];
    if (rob_rsp.r.resp != AxiRespOkay) begin
      fail($sformatf("hit beat %0d of read id %0d has RRESP %0d", beat, reads[handle].id,
                     rob_rsp.r.resp));
    end else if (rob_rsp.r.data !== line_data(line, version)) begin
      fail($sformatf("hit beat %0d of read id %0d at line %h carries data of line %h", beat,
                     reads[handle].id, line, rob_rsp.r.data[63:0]));
    end else if (version < reads[handle].floor[beat]) begin
      fail($sformatf("hit beat %0d of read id %0d at line %h is stale: version %h, newest %h",
                     beat, reads[handle].id, line, version, reads[handle].floor[beat]));
    end else if (!fetched.exists(line) || !fetched[line].exists(version)) begin
      fail($sformatf("hit beat %0d of read id %0d at line %h: version %h was never filled",
                     beat, reads[handle].id, line, version));
    end
  endfunction

  // Close a read and check its hit or miss
  function automatic void finish_read(int handle);
    read_t r;
    r = reads[handle];
    reads[handle].done = 1'b1;
    read_of_id.delete(r.id);
    if (sent.exists(r.id) && sent[r.id].size() != 0) begin
      fail($sformatf("read id %0d ended with %0d memory beats not forwarded", r.id,
                     sent[r.id].size()));
      sent[r.id].delete();
    end
    if (r.expect_kind == ExpectHit && !r.hit) begin
      fail($sformatf("read id %0d of line %h len %0d missed, a hit was due", r.id, r.line, r.len));
    end
    if (r.expect_kind == ExpectMiss && r.hit) begin
      fail($sformatf("read id %0d of line %h len %0d hit, a miss was due", r.id, r.line, r.len));
    end
    if (!r.lookup && r.hit) begin
      fail($sformatf("read id %0d without lookup was served by the cache", r.id));
    end
    if (!r.enabled && enable_seen < r.accepted && r.hit) begin
      fail($sformatf("read id %0d was served by the cache while it was disabled", r.id));
    end
    sc_reads++;
    if (r.hit) sc_hit_reads++;
    else sc_mem_reads++;
  endfunction

  // Monitor every channel; the order matters when one edge takes several handshakes
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - scenario_start > ScenarioCycles) begin
      fail($sformatf("watchdog: no end after %0d cycles", ScenarioCycles));
      $finish;
    end
    if (rst_n) begin
      if (ctrl.enable) enable_seen = cycle;

      // Handshake signals are known, and a memory read waits unchanged for ARREADY
      if ($isunknown({rob_rsp.ar_ready, rob_rsp.r_valid, mem_req.ar_valid, mem_req.r_ready,
                      snoop_ready})) begin
        fail("a handshake signal is unknown");
      end
      if (mem_ar_waiting && (!mem_req.ar_valid || mem_req.ar !== mem_ar_held)) begin
        fail("memory read withdrawn or changed before ARREADY");
      end
      mem_ar_waiting = mem_req.ar_valid && !mem_rsp.ar_ready;
      mem_ar_held = mem_req.ar;

      // Neither memory beats nor hit beats may starve
      mem_stall_run = (mem_rsp.r_valid && !mem_req.r_ready) ? mem_stall_run + 1 : 0;
      if (mem_stall_run > sc_mem_stall) sc_mem_stall = mem_stall_run;
      if (mem_stall_run == StarveCycles + 1) begin
        fail($sformatf("a memory beat waited %0d cycles for RREADY", StarveCycles));
      end

      // Accept a row read
      if (rob_req.ar_valid && rob_rsp.ar_ready) begin
        int h;
        h = ar_handle;
        ar_taken = 1'b1;
        reads[h].accepted = cycle;
        reads[h].enabled = ctrl.enable;
        for (int k = 0; k <= reads[h].len; k++) begin
          longint unsigned line;
          line = reads[h].line + k;
          reads[h].floor[k] = max64(global_floor, line_floor.exists(line) ? line_floor[line] : 0);
        end
        if (ctrl.enable && reads[h].lookup) tb_lookups += reads[h].len + 1;
      end

      // Match a memory read to its row read
      if (mem_req.ar_valid && mem_rsp.ar_ready) begin
        burst_t b;
        int     id;
        id = mem_req.ar.id;
        if (!read_of_id.exists(id) || reads[read_of_id[id]].accepted < 0) begin
          fail($sformatf("memory read id %0d at %h matches no outstanding read", id,
                         mem_req.ar.addr));
        end else begin
          int h;
          h = read_of_id[id];
          if (reads[h].to_memory) fail($sformatf("read id %0d went to memory twice", id));
          if (reads[h].beats != 0) fail($sformatf("read id %0d hit and went to memory", id));
          if (mem_req.ar.addr !== reads[h].line << 6 || mem_req.ar.len !== 8'(reads[h].len)
              || mem_req.ar.size !== 3'd6 || mem_req.ar.burst !== AxiBurstIncr
              || mem_req.ar.cache !== reads[h].attr || mem_req.ar.prot !== reads[h].prot) begin
            fail($sformatf("read id %0d reached memory changed: addr %h len %0d, sent %h len %0d",
                           id, mem_req.ar.addr, mem_req.ar.len, reads[h].line << 6, reads[h].len));
          end
          reads[h].to_memory = 1'b1;
        end
        b.id = id;
        b.line = mem_req.ar.addr >> 6;
        b.len = mem_req.ar.len;
        for (int k = 0; k <= b.len; k++) b.version[k] = version_of(b.line + k);
        b.ready = cycle + $urandom_range(mem_lat_max, mem_lat_min);
        b.beat = 0;
        bursts.push_back(b);
      end

      // Record a memory beat taken by the cache
      if (mem_rsp.r_valid && mem_req.r_ready) begin
        mem_r_taken = 1'b1;
        sent[mem_rsp.r.id].push_back(mem_rsp.r);
        if (mark_read >= 0 && mark_cycle < 0 && read_of_id.exists(mem_rsp.r.id)
            && read_of_id[mem_rsp.r.id] == mark_read) begin
          mark_cycle = cycle;
        end
        tb_mem_beats++;
        if (mem_rsp.r.resp == AxiRespOkay) fetched[mem_r_line][mem_r_version] = 1'b1;
        if (mem_r_version < max64(global_floor, line_floor.exists(mem_r_line)
                                  ? line_floor[mem_r_line] : 0)) sc_stale_fills++;
      end

      // Check a beat to the reorder buffer
      if (rob_rsp.r_valid) begin
        int id;
        id = rob_rsp.r.id;
        tb_rob_beats++;
        if (!read_of_id.exists(id) || reads[read_of_id[id]].accepted < 0) begin
          fail($sformatf("beat with id %0d matches no outstanding read", id));
        end else begin
          int h;
          int k;
          h = read_of_id[id];
          k = reads[h].beats;
          if (k == 0) reads[h].hit = !reads[h].to_memory;
          if (reads[h].to_memory) begin
            if (!sent.exists(id) || sent[id].size() == 0) begin
              fail($sformatf("beat %0d of read id %0d came from neither memory nor a hit", k, id));
            end else if (rob_rsp.r !== sent[id][0]) begin
              fail($sformatf("beat %0d of read id %0d differs from the memory's beat", k, id));
              void'(sent[id].pop_front());
            end else begin
              void'(sent[id].pop_front());
            end
          end else begin
            check_hit_beat(h, k);
            if (k > 0 && cycle - reads[h].last_beat > sc_hit_gap) begin
              sc_hit_gap = cycle - reads[h].last_beat;
              if (sc_hit_gap > StarveCycles) begin
                fail($sformatf("hit beat %0d of read id %0d came %0d cycles after the one before",
                               k, id, sc_hit_gap));
              end
            end
            if (mark_cycle >= 0 && cycle > mark_cycle && reads[h].line == mark_line) marked_beats++;
            tb_hit_beats++;
            sc_hit_beats++;
          end
          if (rob_rsp.r.last !== (k == reads[h].len)) begin
            fail($sformatf("beat %0d of read id %0d (len %0d) has RLAST %0d", k, id, reads[h].len,
                           rob_rsp.r.last));
          end
          reads[h].beats++;
          reads[h].last_beat = cycle;
          sc_beats++;
          if (k >= reads[h].len) finish_read(h);
        end
      end

      // Complete a snoop
      if (snoop_valid && snoop_ready) begin
        int latency;
        snoop_taken = 1'b1;
        latency = cycle - snoop_start;
        if (latency > sc_snoop_latency) sc_snoop_latency = latency;
        if (latency > snoop.len + 1 + SnoopSlack) begin
          fail($sformatf("snoop of %0d lines took %0d cycles", snoop.len + 1, latency));
        end
        for (int k = 0; k <= snoop.len; k++) begin
          longint unsigned line;
          line = snoop.line + k;
          line_floor[line] = max64(line_floor.exists(line) ? line_floor[line] : 0, written[k]);
        end
        sc_snoops++;
      end

      // Raise the floor of every line at an invalidate
      if (cmd.invalidate) global_floor = {gen, 32'd0};
      if (cmd.clear) begin
        tb_lookups = 0;
        tb_hit_beats = 0;
        tb_rob_beats = 0;
        tb_mem_beats = 0;
      end
    end
  end

  // Wait for a read to end
  task automatic wait_read(int handle);
    while (!reads[handle].done) @(negedge clk);
  endtask

  // Wait for a read to reach memory
  task automatic wait_memory(int handle);
    while (!reads[handle].to_memory) @(negedge clk);
  endtask

  // Wait until no read, beat or snoop is outstanding
  task automatic wait_idle();
    do @(negedge clk);
    while (ar_queue.size() != 0 || read_of_id.size() != 0 || bursts.size() != 0
           || write_queue.size() != 0 || snoop_busy || rob_req.ar_valid);
    repeat (8) @(negedge clk);
  endtask

  // Issue one read and wait for it
  task automatic read_now(longint unsigned line, int len, int expect_kind = ExpectAny,
                          bit lookup = 1'b1, bit alloc = 1'b1);
    wait_read(push_read(line, len, expect_kind, lookup, alloc));
  endtask

  // Read whole pages, one burst each
  task automatic read_pages(longint unsigned line, int lines, int expect_kind = ExpectAny,
                            bit lookup = 1'b1, bit alloc = 1'b1);
    for (int k = 0; k < lines; k += PageLines) begin
      void'(push_read(line + k, (lines - k < PageLines ? lines - k : PageLines) - 1, expect_kind,
                      lookup, alloc));
    end
  endtask

  // Land a write and queue its snoop
  task automatic write_lines(longint unsigned line, int len, int delay = 0);
    write_t w;
    w.line = line;
    w.len = len;
    w.delay = delay;
    write_queue.push_back(w);
  endtask

  // Pulse a command for one cycle
  task automatic pulse(bit invalidate, bit unpin, bit clear);
    @(negedge clk);
    cmd.invalidate = invalidate;
    cmd.unpin = unpin;
    cmd.clear = clear;
    @(negedge clk);
    cmd = '0;
  endtask

  // Change memory behind the cache, then invalidate as software must
  task automatic invalidate(bit other_writer = 1'b1);
    if (other_writer) begin
      @(negedge clk);
      gen++;
      repeat ($urandom_range(4, 0)) @(negedge clk);
    end
    pulse(1'b1, 1'b0, 1'b0);
  endtask

  // Disable or enable the cache as the register block does; disabling also invalidates
  task automatic set_enable(bit enable, bit other_writer = 1'b1);
    if (!enable && other_writer) begin
      @(negedge clk);
      gen++;
      repeat ($urandom_range(4, 0)) @(negedge clk);
    end
    @(negedge clk);
    if (!enable && ctrl.enable) cmd.invalidate = 1'b1;
    ctrl.enable = enable;
    @(negedge clk);
    cmd = '0;
  endtask

  task automatic set_window(int window, longint unsigned base, int lines, bit enable = 1'b1);
    @(negedge clk);
    ctrl.pin[window].base = (AddrW - 6)'(base);
    ctrl.pin[window].lines = lines;
    ctrl.pin[window].enable = enable;
  endtask

  // Clear the counters while idle, so that the testbench counts stay exact
  task automatic clear_counters();
    wait_idle();
    pulse(1'b0, 1'b0, 1'b1);
    counts_exact = 1'b1;
  endtask

  // Compare the counters with the testbench counts
  task automatic check_counters(int overflows = -1);
    wait_idle();
    if (counts_exact) begin
      if (cnt.lookups !== 32'(tb_lookups)) begin
        fail($sformatf("LOOKUPS %0d, %0d lines looked up", cnt.lookups, tb_lookups));
      end
      if (cnt.hits !== 32'(tb_hit_beats)) begin
        fail($sformatf("HITS %0d, %0d hit beats seen", cnt.hits, tb_hit_beats));
      end
      if (32'(tb_mem_beats) !== 32'(tb_rob_beats) - cnt.hits) begin
        fail($sformatf("memory beats %0d, all beats %0d minus HITS %0d", tb_mem_beats,
                       tb_rob_beats, cnt.hits));
      end
    end
    if (overflows >= 0 && cnt.pin_overflows !== 32'(overflows)) begin
      fail($sformatf("PIN_OVERFLOWS %0d, %0d due", cnt.pin_overflows, overflows));
    end
  endtask

  // Reset the cache and the testbench's own pending state
  task automatic reset_dut(int hold = 4);
    @(negedge clk);
    rst_n = 1'b0;
    reset_count++;
    foreach (read_of_id[id]) reads[read_of_id[id]].done = 1'b1;
    read_of_id.delete();
    ar_queue.delete();
    bursts.delete();
    sent.delete();
    write_queue.delete();
    fetched.delete();
    rob_req = '0;
    rob_req.r_ready = 1'b1;
    rob_side = '0;
    mem_rsp = '0;
    snoop_valid = 1'b0;
    snoop = '0;
    ctrl = '0;
    cmd = '0;
    ar_taken = 1'b0;
    mem_r_taken = 1'b0;
    mem_ar_waiting = 1'b0;
    mem_stall_run = 0;
    gen++;
    global_floor = {gen, 32'd0};
    tb_lookups = 0;
    tb_hit_beats = 0;
    tb_rob_beats = 0;
    tb_mem_beats = 0;
    counts_exact = 1'b1;
    repeat (hold) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (cnt !== '0) fail("counters are not 0 after reset");
    if (rob_rsp.r_valid !== 1'b0 || mem_req.ar_valid !== 1'b0) fail("bus valid after reset");
  endtask

  // Default timing of every bus
  task automatic default_timing();
    ar_gap_pct = 20;
    mem_ar_ready_pct = 80;
    mem_r_gap_pct = 10;
    mem_lat_min = 2;
    mem_lat_max = 40;
    mem_err_pct = 0;
    mem_newest_first = 1'b0;
  endtask

  // Count hit beats of a row after an event
  task automatic mark(longint unsigned line, int read = -1);
    mark_line = line;
    mark_read = read;
    mark_cycle = read >= 0 ? -1 : cycle;
  endtask

  // Start a scenario from reset with the cache enabled
  task automatic start_scenario(string name);
    scenario = name;
    scenario_start = cycle;
    sc_errors = 0;
    sc_reads = 0;
    sc_beats = 0;
    sc_hit_beats = 0;
    sc_hit_reads = 0;
    sc_mem_reads = 0;
    sc_snoops = 0;
    sc_snoop_latency = 0;
    sc_mem_stall = 0;
    sc_stale_fills = 0;
    sc_hit_gap = 0;
    mem_stall_run = 0;
    mark_read = -1;
    mark_cycle = -1;
    marked_beats = 0;
    $display("%s: start, %0d lines, %0d sets", name, Cfg.cache_lines, Sets);
    default_timing();
    reset_dut();
    set_enable(1'b1);
  endtask

  // Report a scenario; one that checked no beat fails
  task automatic end_scenario();
    wait_idle();
    check_counters();
    if (sc_beats == 0 || sc_reads == 0) fail("no beat was checked");
    $display("%s: %0d reads (%0d hits, %0d to memory), %0d beats checked, %0d hit beats, %0d snoops (longest %0d cycles), %0d cycles",
             scenario, sc_reads, sc_hit_reads, sc_mem_reads, sc_beats, sc_hit_beats, sc_snoops,
             sc_snoop_latency, cycle - scenario_start);
    $display("%s: longest wait of a memory beat %0d cycles, longest gap in a hit read %0d cycles, %0d memory beats older than a completed write",
             scenario, sc_mem_stall, sc_hit_gap, sc_stale_fills);
    if (sc_errors == 0) $display("%s: PASS", scenario);
    else $display("%s: FAIL, %0d errors", scenario, sc_errors);
  endtask

  `include "tb_cache_scenarios.svh"

endmodule
