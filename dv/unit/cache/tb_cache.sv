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
  localparam int unsigned CrowdReads = 48;

  // Cycles past its last line by which a read's lookup is surely over
  localparam int unsigned LookupSlack = 8;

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
    logic [3:0]      ar_cache;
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
    longint unsigned floor[PageLines];
  } read_t;

  // One burst at the memory, with the versions it read at AR
  typedef struct {
    int              id;
    longint unsigned line;
    int              len;
    longint unsigned version[PageLines];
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
  bit              trace;
  bit              reset_noted;
  int              scenarios_run;
  longint          cycle;
  int              errors;
  read_t           reads                  [        $];
  int              read_of_id             [int];
  int              ar_queue               [        $];
  burst_t          bursts                 [        $];
  row_r_t          sent                   [int]              [$];
  int unsigned     line_version           [longint unsigned];
  int unsigned     generation;
  longint unsigned line_floor             [longint unsigned];
  longint unsigned global_floor;
  bit              fetched                [longint unsigned] [longint unsigned];
  write_t          write_queue            [        $];
  longint unsigned written                [PageLines];
  bit              snoop_busy;
  bit              snoop_taken;
  longint          snoop_start;
  int              reset_count;
  longint          enable_seen;

  // Hit beats of one row after a marked event, from reads queued before mark_before
  int              mark_read;
  int              mark_before;
  longint          mark_cycle;
  longint unsigned mark_line;
  int              marked_beats;

  // Memory read waiting for ARREADY
  bit              mem_ar_waiting;
  row_ar_t         mem_ar_held;

  // Bus driver state
  bit              ar_taken;
  int              ar_handle;
  bit              mem_r_taken;
  longint unsigned mem_r_line;
  longint unsigned mem_r_version;

  // Stimulus knobs
  int              id_span;
  int              ar_gap_pct;
  int              mem_ar_ready_pct;
  int              mem_r_gap_pct;
  int              mem_latency_min;
  int              mem_latency_max;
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
  int              scenario_errors;
  int              scenario_reads;
  int              scenario_beats;
  int              scenario_hit_beats;
  int              scenario_hit_reads;
  int              scenario_mem_reads;
  int              scenario_snoops;
  int              scenario_snoop_latency;
  int              scenario_mem_stall;
  int              scenario_stale_fills;
  int              scenario_hit_gap;
  int              scenario_early_ars;
  int              mem_stall_run;

  // Report a failed check
  function automatic void fail(string message);
    $error("[%0d] %s: %s", cycle, scenario, message);
    errors++;
    scenario_errors++;
  endfunction

  // Address regions, apart in the high tag bits; offsets keep set = offset mod Sets
  function automatic longint unsigned region(int r);
    return (64'(r + 1) << 36) | (64'(r & 1) << 57) | (64'(r & 2) << 45);
  endfunction

  function automatic longint unsigned version_of(longint unsigned line);
    return {generation, line_version.exists(line) ? line_version[line] : 32'd0};
  endfunction

  function automatic longint unsigned max64(longint unsigned a, longint unsigned b);
    return a > b ? a : b;
  endfunction

  // Memory content of a line at a version; error beats carry its complement
  function automatic logic [RowDataW-1:0] line_data(longint unsigned line,
                                                    longint unsigned version);
    logic            [RowDataW-1:0] data;
    longint unsigned                mix;
    data[63:0] = line;
    data[127:64] = version;
    mix = line * 64'h9E37_79B9_7F4A_7C15 + version * 64'hC2B2_AE3D_27D4_EB4F;
    for (int k = 2; k < RowDataW / 64; k++) begin
      mix = (mix ^ (mix >> 29)) * 64'hBF58_476D_1CE4_E5B9 + 64'(k);
      data[64*k+:64] = mix;
    end
    return data;
  endfunction

  // Pick a free read ID below id_span, or -1; a small span reuses IDs at once
  function automatic int free_id();
    int start;
    start = $urandom_range(id_span - 1, 0);
    for (int k = 0; k < id_span; k++) begin
      if (!read_of_id.exists((start + k) % id_span)) return (start + k) % id_span;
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
    r.ar_cache = 4'($urandom);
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
          rob_req.ar.cache = reads[handle].ar_cache;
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
        int seen_id [int];
        eligible.delete();
        seen_id.delete();
        mem_rsp.r_valid = 1'b0;
        if ($urandom_range(99, 0) >= mem_r_gap_pct) begin
          for (int k = 0; k < bursts.size(); k++) begin
            int id;
            bit held;
            id   = bursts[k].id;
            held = read_of_id.exists(id) && reads[read_of_id[id]].hold;
            if (!seen_id.exists(id) && !held && bursts[k].ready <= cycle) eligible.push_back(k);
            seen_id[id] = 1;
          end
        end
        if (eligible.size() != 0) begin
          int              pick;
          int              forced;
          int              resp;
          longint unsigned line;
          pick = mem_newest_first ? eligible[eligible.size()-1] :
              eligible[$urandom_range(eligible.size()-1, 0)];
          line = bursts[pick].line + bursts[pick].beat;
          forced = -1;
          if (read_of_id.exists(bursts[pick].id)) begin
            forced = reads[read_of_id[bursts[pick].id]].force_resp;
          end
          resp = AxiRespOkay;
          if (forced >= 0) resp = forced;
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
          line_version[line] = (line_version.exists(line) ? line_version[line] : 0) + 1;
          written[k] = version_of(line);
        end
        repeat (w.delay) @(negedge clk);
        if (epoch == reset_count) begin
          snoop_taken = 1'b0;
          snoop_valid = 1'b1;
          snoop.line  = (AddrW - 6)'(w.line);
          snoop.len   = 8'(w.len);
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
      fail($sformatf(
           "hit beat %0d of read id %0d has RRESP %0d", beat, reads[handle].id, rob_rsp.r.resp));
    end else if (rob_rsp.r.data !== line_data(line, version)) begin
      fail($sformatf(
           "hit beat %0d of read id %0d at line %h carries data of line %h",
           beat,
           reads[handle].id,
           line,
           rob_rsp.r.data[63:0]
           ));
    end else if (version < reads[handle].floor[beat]) begin
      fail($sformatf(
           "hit beat %0d of read id %0d at line %h is stale: version %h, newest %h",
           beat,
           reads[handle].id,
           line,
           version,
           reads[handle].floor[beat]
           ));
    end else if (!fetched.exists(line) || !fetched[line].exists(version)) begin
      fail($sformatf(
           "hit beat %0d of read id %0d at line %h: version %h was never filled",
           beat,
           reads[handle].id,
           line,
           version
           ));
    end
  endfunction

  // Close a read and check its hit or miss
  function automatic void finish_read(int handle);
    read_t r;
    r = reads[handle];
    reads[handle].done = 1'b1;
    read_of_id.delete(r.id);
    if (sent.exists(r.id) && sent[r.id].size() != 0) begin
      fail($sformatf(
           "read id %0d ended with %0d memory beats not forwarded", r.id, sent[r.id].size()));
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
    if (trace) begin
      $display("[%0d] read id %0d line %h len %0d lookup %0d alloc %0d accepted %0d: %s", cycle,
               r.id, r.line, r.len, r.lookup, r.alloc, r.accepted, r.hit ? "hit" : "miss");
    end
    scenario_reads++;
    if (r.hit) scenario_hit_reads++;
    else scenario_mem_reads++;
  endfunction

  // Monitor every channel; the order matters when one edge takes several handshakes
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - scenario_start > ScenarioCycles) begin
      fail($sformatf("watchdog: no end after %0d cycles", ScenarioCycles));
      $finish;
    end
    // The memory side is the block's row port, which starts and accepts no transfer in reset
    if (!rst_n && (mem_req.ar_valid !== 1'b0 || mem_req.r_ready !== 1'b0)) begin
      if (!reset_noted) begin
        fail($sformatf("row port in reset: ARVALID %b, RREADY %b", mem_req.ar_valid, mem_req.r_ready
             ));
      end
      reset_noted = 1'b1;
    end
    if (rst_n) reset_noted = 1'b0;

    if (rst_n) begin
      if (ctrl.enable) enable_seen = cycle;

      // Handshake signals are known, and a memory read waits unchanged for ARREADY
      if ($isunknown(
              {rob_rsp.ar_ready, rob_rsp.r_valid, mem_req.ar_valid, mem_req.r_ready, snoop_ready}
          )) begin
        fail("a handshake signal is unknown");
      end
      if (mem_ar_waiting && (!mem_req.ar_valid || mem_req.ar !== mem_ar_held)) begin
        fail("memory read withdrawn or changed before ARREADY");
      end
      mem_ar_waiting = mem_req.ar_valid && !mem_rsp.ar_ready;
      mem_ar_held = mem_req.ar;

      // Neither memory beats nor hit beats may starve
      mem_stall_run = (mem_rsp.r_valid && !mem_req.r_ready) ? mem_stall_run + 1 : 0;
      if (mem_stall_run > scenario_mem_stall) scenario_mem_stall = mem_stall_run;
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
          fail($sformatf("memory read id %0d at %h matches no outstanding read", id, mem_req.ar.addr
               ));
        end else begin
          int h;
          h = read_of_id[id];
          if (reads[h].to_memory) fail($sformatf("read id %0d went to memory twice", id));
          if (reads[h].beats != 0) fail($sformatf("read id %0d hit and went to memory", id));
          if (mem_req.ar.addr !== reads[h].line << 6 || mem_req.ar.len !== 8'(reads[h].len)
              || mem_req.ar.size !== 3'd6 || mem_req.ar.burst !== AxiBurstIncr
              || mem_req.ar.cache !== reads[h].ar_cache || mem_req.ar.prot !== reads[h].prot) begin
            fail($sformatf(
                 "read id %0d reached memory changed: addr %h len %0d, sent %h len %0d",
                 id,
                 mem_req.ar.addr,
                 mem_req.ar.len,
                 reads[h].line << 6,
                 reads[h].len
                 ));
          end
          reads[h].to_memory = 1'b1;
          if (reads[h].lookup && reads[h].enabled && cycle - reads[h].accepted <= reads[h].len)
            scenario_early_ars++;
        end
        b.id   = id;
        b.line = mem_req.ar.addr >> 6;
        b.len  = mem_req.ar.len;
        for (int k = 0; k <= b.len; k++) b.version[k] = version_of(b.line + k);
        b.ready = cycle + $urandom_range(mem_latency_max, mem_latency_min);
        b.beat  = 0;
        bursts.push_back(b);
      end

      // Record a memory beat taken by the cache, which must wait for the read's whole lookup
      if (mem_rsp.r_valid && mem_req.r_ready) begin
        mem_r_taken = 1'b1;
        if (read_of_id.exists(mem_rsp.r.id)) begin
          int h;
          h = read_of_id[mem_rsp.r.id];
          if (reads[h].lookup && reads[h].enabled && cycle - reads[h].accepted <= reads[h].len) begin
            fail($sformatf(
                 "memory beat of read id %0d of %0d lines taken %0d cycles after its AR",
                 mem_rsp.r.id,
                 reads[h].len + 1,
                 cycle - reads[h].accepted
                 ));
          end
        end
        sent[mem_rsp.r.id].push_back(mem_rsp.r);
        if (mark_read >= 0 && mark_cycle < 0 && read_of_id.exists(
                mem_rsp.r.id
            ) && read_of_id[mem_rsp.r.id] == mark_read) begin
          mark_cycle = cycle;
        end
        tb_mem_beats++;
        if (mem_rsp.r.resp == AxiRespOkay) fetched[mem_r_line][mem_r_version] = 1'b1;
        if (mem_r_version < max64(
                global_floor, line_floor.exists(mem_r_line) ? line_floor[mem_r_line] : 0
            ))
          scenario_stale_fills++;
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
            if (k > 0 && cycle - reads[h].last_beat > scenario_hit_gap) begin
              scenario_hit_gap = cycle - reads[h].last_beat;
              if (scenario_hit_gap > StarveCycles) begin
                fail($sformatf(
                     "hit beat %0d of read id %0d came %0d cycles after the one before",
                     k,
                     id,
                     scenario_hit_gap
                     ));
              end
            end
            if (mark_cycle >= 0 && cycle > mark_cycle && reads[h].line == mark_line
                && h < mark_before)
              marked_beats++;
            tb_hit_beats++;
            scenario_hit_beats++;
          end
          if (rob_rsp.r.last !== (k == reads[h].len)) begin
            fail($sformatf("beat %0d of read id %0d has RLAST %0d", k, id, rob_rsp.r.last));
          end
          reads[h].beats++;
          reads[h].last_beat = cycle;
          scenario_beats++;
          if (k >= reads[h].len) finish_read(h);
        end
      end

      // Complete a snoop
      if (snoop_valid && snoop_ready) begin
        int latency;
        snoop_taken = 1'b1;
        latency = cycle - snoop_start;
        if (latency > scenario_snoop_latency) scenario_snoop_latency = latency;
        if (latency > snoop.len + 1 + SnoopSlack) begin
          fail($sformatf("snoop of %0d lines took %0d cycles", snoop.len + 1, latency));
        end
        for (int k = 0; k <= snoop.len; k++) begin
          longint unsigned line;
          line = snoop.line + k;
          line_floor[line] = max64(line_floor.exists(line) ? line_floor[line] : 0, written[k]);
        end
        scenario_snoops++;
      end

      // Raise the floor of every line at an invalidate
      if (cmd.invalidate) global_floor = {generation, 32'd0};
      if (cmd.clear) begin
        tb_lookups   = 0;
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
    do
      @(negedge clk);
    while (ar_queue.size() != 0 || read_of_id.size() != 0 || bursts.size() != 0 ||
           write_queue.size() != 0 || snoop_busy || rob_req.ar_valid);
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
    w.line  = line;
    w.len   = len;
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
      generation++;
      repeat ($urandom_range(4, 0)) @(negedge clk);
    end
    pulse(1'b1, 1'b0, 1'b0);
  endtask

  // Disable or enable the cache as the register block does; disabling also invalidates
  task automatic set_enable(bit enable, bit other_writer = 1'b1);
    if (!enable && other_writer) begin
      @(negedge clk);
      generation++;
      repeat ($urandom_range(4, 0)) @(negedge clk);
    end
    @(negedge clk);
    if (!enable && ctrl.enable) cmd.invalidate = 1'b1;
    ctrl.enable = enable;
    @(negedge clk);
    cmd = '0;
  endtask

  // Write a pin window; reads queued after this return are accepted after the write
  task automatic set_window(int window, longint unsigned base, int lines, bit enable = 1'b1);
    @(negedge clk);
    ctrl.pin[window].base   = (AddrW - 6)'(base);
    ctrl.pin[window].lines  = lines;
    ctrl.pin[window].enable = enable;
    @(negedge clk);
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
        fail($sformatf(
             "memory beats %0d, all beats %0d minus HITS %0d", tb_mem_beats, tb_rob_beats, cnt.hits
             ));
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
    generation++;
    global_floor = {generation, 32'd0};
    tb_lookups   = 0;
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
    id_span = Ids;
    ar_gap_pct = 20;
    mem_ar_ready_pct = 80;
    mem_r_gap_pct = 10;
    mem_latency_min = 2;
    mem_latency_max = 40;
    mem_err_pct = 0;
    mem_newest_first = 1'b0;
  endtask

  // Count hit beats of a row after an event, or after the first memory beat of a read. Only
  // reads pushed before that read, or before the handle limit when given, are counted.
  task automatic mark(longint unsigned line, int read = -1, int limit = -1);
    mark_line   = line;
    mark_read   = read;
    mark_before = limit >= 0 ? limit : read >= 0 ? read : reads.size();
    mark_cycle  = read >= 0 ? -1 : cycle;
  endtask

  // Start a scenario from reset with the cache enabled
  task automatic start_scenario(string name);
    scenario = name;
    scenario_start = cycle;
    scenario_errors = 0;
    scenario_reads = 0;
    scenario_beats = 0;
    scenario_hit_beats = 0;
    scenario_hit_reads = 0;
    scenario_mem_reads = 0;
    scenario_snoops = 0;
    scenario_snoop_latency = 0;
    scenario_mem_stall = 0;
    scenario_stale_fills = 0;
    scenario_hit_gap = 0;
    scenario_early_ars = 0;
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
    if (scenario_beats == 0 || scenario_reads == 0) fail("no beat was checked");
    $display("%s: %0d reads (%0d hits, %0d to memory), %0d beats checked, %0d hit beats", scenario,
             scenario_reads, scenario_hit_reads, scenario_mem_reads, scenario_beats,
             scenario_hit_beats);
    $display("%s: %0d snoops (longest %0d cycles), %0d cycles", scenario, scenario_snoops,
             scenario_snoop_latency, cycle - scenario_start);
    $display("%s: longest wait of a memory beat %0d cycles, longest gap in a hit read %0d cycles",
             scenario, scenario_mem_stall, scenario_hit_gap);
    $display("%s: %0d memory beats older than a completed write", scenario, scenario_stale_fills);
    $display("%s: %0d reads at memory before the end of their lookup", scenario,
             scenario_early_ars);
    if (scenario_errors == 0) $display("%s: PASS", scenario);
    else $display("%s: FAIL, %0d errors", scenario, scenario_errors);
  endtask

  // Fill three ways of every set with lines of an enabled pin window
  task automatic pin_three_ways(longint unsigned base);
    set_window(0, base, 3 * Sets);
    read_pages(base, 3 * Sets, ExpectMiss);
    wait_idle();
    read_pages(base, 3 * Sets, ExpectHit);
    check_counters(0);
  endtask

  // Hold lookup-free page reads at memory, then release them with no gaps. Memory beats then
  // fill the R path for CrowdReads pages, so every hit beat waits out the cache's arbitration
  // bound, whatever it is, and a competing fill lands while earlier hits are still queued.
  task automatic crowd_memory(longint unsigned base, ref int handles[$]);
    handles.delete();
    for (int k = 0; k < CrowdReads; k++) begin
      handles.push_back(push_read(
                        base + k * PageLines, PageLines - 1, ExpectMiss, 1'b0, 1'b0, -1, 1'b1));
    end
    foreach (handles[k]) wait_memory(handles[k]);
    mem_r_gap_pct = 0;
    mem_latency_min = 1;
    mem_latency_max = 3;
    mem_newest_first = 1'b1;
    release_reads(handles);
  endtask

  task automatic release_reads(ref int handles[$]);
    foreach (handles[k]) reads[handles[k]].hold = 1'b0;
  endtask

  // Hold the beats of possible misses at the memory until their lookups are over, as a memory
  // slower than the lookup would. A beat waiting at the port for its lookup would otherwise let
  // the queued hits drain first.
  task automatic release_after_lookup(ref int handles[$]);
    foreach (handles[k]) begin
      while (!reads[handles[k]].to_memory && !reads[handles[k]].done) @(negedge clk);
      repeat (reads[handles[k]].len + LookupSlack) @(negedge clk);
      reads[handles[k]].hold = 1'b0;
    end
  endtask

  // Catches a way reused while hit reads of it are still queued: the queued hit then returns the
  // new line's data, which the data check sees as the wrong line. Also catches a pinned line
  // evicted by unpinned traffic, which then misses.
  task automatic scenario_queued_hit_pinned();
    longint unsigned window;
    int              filler           [$];
    int              held             [$];
    int              row_b_read;
    int              row_b_held       [$];
    int              pinned_late;
    int              invalidated_late;
    start_scenario("cache_unit_queued_hit_pinned");
    pinned_late = 0;
    invalidated_late = 0;
    window = region(1);
    pin_three_ways(window);

    // Stream unpinned lines past the pinned ones; a window change leaves earlier pins
    set_window(0, window, 3 * Sets, 1'b0);
    for (int round = 0; round < 8; round++) begin
      for (int page = 0; page < Sets / PageLines; page++) begin
        void'(push_read(region(2) + round * Lines + page * PageLines, PageLines - 1, ExpectMiss));
        void'(push_read(
            window + ($urandom_range(
                2, 0
            ) * Sets) + page * PageLines + $urandom_range(
                31, 0
            ),
            $urandom_range(
                31, 0
            ),
            ExpectHit
        ));
      end
    end
    wait_idle();
    read_pages(window, 3 * Sets, ExpectHit);
    wait_idle();
    $display("%s: pinned lines held under streaming", scenario);

    // Queue hits on the fourth way, then miss on its sets with a fast fill
    for (int round = 0; round < 4; round++) begin
      longint unsigned row_a;
      longint unsigned row_b;
      int              page;
      page  = $urandom_range(Sets / PageLines - 1, 0);
      row_a = region(3) + round * Lines + page * PageLines;
      row_b = region(4) + round * Lines + page * PageLines;
      read_now(row_a, PageLines - 1);
      read_now(row_a, PageLines - 1, ExpectHit);
      crowd_memory(region(5) + round * CrowdReads * PageLines, filler);
      void'(push_read(row_a, PageLines - 1, ExpectHit));
      held.delete();
      held.push_back(push_read(row_b, PageLines - 1, ExpectMiss, 1'b1, 1'b1, -1, 1'b1));
      mark(row_a, held[0]);

      // Queue more hits behind the miss; row A may since have lost sets to row B
      for (int w = 0; w < 3; w++)
      void'(push_read(window + w * Sets + page * PageLines, PageLines - 1, ExpectHit));
      held.push_back(push_read(row_a, PageLines - 1, ExpectAny, 1'b1, 1'b1, -1, 1'b1));
      release_after_lookup(held);
      wait_idle();
      $display("%s: round %0d, %0d hit beats of row A after row B's first fill", scenario, round,
               marked_beats);
      if (marked_beats == 0) fail("no hit of row A left after row B's first fill");
      pinned_late += marked_beats;
      marked_beats = 0;
      default_timing();
      read_now(row_a, PageLines - 1);
      read_now(row_b, PageLines - 1);
    end
    $display("%s: pinned sets done", scenario);

    // Repeat with the fourth way's row invalidated, or snooped, while its hits are queued
    for (int round = 0; round < 4; round++) begin
      longint unsigned row_a;
      longint unsigned row_b;
      int              page;
      reset_dut();
      set_enable(1'b1);
      page  = $urandom_range(Sets / PageLines - 1, 0);
      row_a = region(6) + page * PageLines;
      row_b = region(7) + page * PageLines;
      read_now(row_a, PageLines - 1, ExpectMiss);
      read_now(row_a, PageLines - 1, ExpectHit);

      // Make the other three ways pending
      held.delete();
      for (int w = 0; w < 3; w++) begin
        held.push_back(
            push_read(
            region(8 + w) + page * PageLines, PageLines - 1, ExpectMiss, 1'b1, 1'b1, -1, 1'b1));
      end
      foreach (held[k]) wait_memory(held[k]);
      crowd_memory(region(11), filler);

      // Invalidate or snoop row A while its hits are queued and row B is looked up
      for (int k = 0; k < 2; k++) void'(push_read(row_a, PageLines - 1));
      row_b_read = push_read(row_b, PageLines - 1, ExpectMiss, 1'b1, 1'b1, -1, 1'b1);
      while (reads[row_b_read].accepted < 0) @(negedge clk);
      mark(row_a, row_b_read);
      repeat ($urandom_range(48, 0)) @(negedge clk);
      if (round % 2 == 0) begin
        invalidate();
      end else begin
        write_lines(row_a, PageLines - 1);
        while (write_queue.size() != 0 || snoop_busy) @(negedge clk);
      end
      row_b_held.delete();
      row_b_held.push_back(row_b_read);
      release_after_lookup(row_b_held);

      // Count only hit beats after both the drop and row B's first fill
      if (mark_cycle >= 0) begin
        mark(row_a, -1, row_b_read);
        marked_beats = 0;
      end
      wait_read(row_b_read);
      release_reads(held);
      wait_idle();
      default_timing();
      $display("%s: round %0d, %0d hit beats of row A after its drop and row B's first fill",
               scenario, round, marked_beats);
      if (marked_beats == 0) fail("no hit of row A left after its drop and row B's first fill");
      invalidated_late += marked_beats;
      mark(0);
      marked_beats = 0;

      // Fills of the dropped lines must not have been installed
      for (int w = 0; w < 3; w++) read_now(region(8 + w) + page * PageLines, PageLines - 1);
      read_now(row_a, PageLines - 1);
    end

    // Report hit beats across the events
    $display("%s: %0d hit beats of row A after row B's first fill, %0d after a drop and a fill",
             scenario, pinned_late, invalidated_late);
    end_scenario();
  endtask

  // Catches a fill keyed on the line and not on its read: a non-owner's beat that changes the
  // line lets another address take the way, and the owner's fill then validates it under the
  // other tag, so a later read of that address gets the first line's data.
  task automatic scenario_duplicate_slverr();
    longint unsigned window;
    start_scenario("cache_unit_duplicate_slverr");
    mem_err_pct = 0;
    window = region(1);
    pin_three_ways(window);
    for (int round = 0; round < 32; round++) begin
      longint unsigned line_x;
      longint unsigned line_z;
      int              owner;
      int              other;
      int              other_resp;
      int              owner_resp;
      line_x = region(2) + (round * 7) % Sets;
      line_z = region(3) + (round * 7) % Sets;
      other_resp = (round % 4 == 1) ? AxiRespDecerr
          : (round % 4 == 2) ? AxiRespOkay : AxiRespSlverr;
      owner_resp = (round % 4 == 2) ? AxiRespSlverr
          : (round % 4 == 3) ? AxiRespDecerr : AxiRespOkay;

      // Owner allocates and waits at memory; the second read misses on the pending line
      owner = push_read(line_x, 0, ExpectMiss, 1'b1, 1'b1, -1, 1'b1, owner_resp);
      wait_memory(owner);
      other = push_read(line_x, 0, ExpectMiss, 1'b1, 1'b1, -1, 1'b0, other_resp);
      wait_read(other);

      // Another address of the set finds no way
      read_now(line_z, 0, ExpectMiss);
      reads[owner].hold = 1'b0;
      wait_read(owner);
      read_now(line_x, 0, owner_resp == AxiRespOkay ? ExpectHit : ExpectMiss);
      read_now(line_z, 0, ExpectMiss);
      wait_idle();
    end
    end_scenario();
  endtask

  // Catches an allocation not forwarded to the next lookup of its set: the same line then takes
  // a second way, evicting a line that is then missing, and a snoop may leave the other copy.
  task automatic scenario_back_to_back();
    start_scenario("cache_unit_back_to_back");
    for (int round = 0; round < 8; round++) begin
      int              page;
      longint unsigned line_x;
      page = round % (Sets / PageLines);
      ar_gap_pct = 0;
      mem_ar_ready_pct = round % 2 ? 100 : 60;
      mem_latency_min = round < 4 ? 1 : 20;
      mem_latency_max = round < 4 ? 4 : 60;
      if (round == 4) begin
        reset_dut();
        set_enable(1'b1);
      end else begin
        invalidate(1'b0);
      end

      // Three lines of every set valid, the fourth way free
      for (int w = 0; w < 3; w++)
      read_pages(region(2 + w) + round * Lines + page * PageLines, PageLines, ExpectMiss);
      wait_idle();

      // Read one line of each set back to back, also as the tail of a two-line burst
      line_x = region(5) + round * Lines + page * PageLines;
      for (int s = 0; s < PageLines; s++) begin
        void'(push_read(line_x + s, 0, ExpectMiss));
        void'(push_read(line_x + s, 0));
        if (s < PageLines - 1 && s % 3 == 0) void'(push_read(line_x + s, 1));
      end
      wait_idle();

      // Every line still has its way
      for (int w = 0; w < 3; w++)
      read_pages(region(2 + w) + round * Lines + page * PageLines, PageLines, ExpectHit);
      read_pages(line_x, PageLines, ExpectHit);
      wait_idle();

      // A snoop must leave no copy
      write_lines(line_x, PageLines - 1);
      wait_idle();
      read_pages(line_x, PageLines, ExpectMiss);
      wait_idle();
    end

    // Replacement order: lowest invalid way first, then the pseudo-LRU victim
    for (int pattern = 0; pattern < 2; pattern++) begin
      longint unsigned row[5];
      invalidate(1'b0);
      for (int r = 0; r < 5; r++) row[r] = region(20 + r) + pattern * Lines;
      for (int r = 0; r < 4; r++) read_now(row[r], PageLines - 1, ExpectMiss);
      if (pattern == 0) begin
        read_now(row[1], PageLines - 1, ExpectHit);
        read_now(row[3], PageLines - 1, ExpectHit);
        read_now(row[0], PageLines - 1, ExpectHit);
      end else begin
        read_now(row[2], PageLines - 1, ExpectHit);
        read_now(row[0], PageLines - 1, ExpectHit);
      end
      read_now(row[4], PageLines - 1, ExpectMiss);
      for (int r = 0; r < 5; r++) begin
        if (r != 2 + pattern) read_now(row[r], PageLines - 1, ExpectHit);
      end
      read_now(row[2+pattern], PageLines - 1, ExpectMiss);
    end
    $display("%s: replacement order done", scenario);

    // Lines that differ in one high address bit share a set and never a tag
    for (int bit_index = 12; bit_index < AddrW - 6; bit_index += 3) begin
      longint unsigned line_x;
      invalidate(1'b0);
      line_x = region(13) + $urandom_range(Sets - 1, 0);
      read_now(line_x, 0, ExpectMiss);
      read_now(line_x ^ (64'd1 << bit_index), 0, ExpectMiss);
      read_now(line_x, 0, ExpectHit);
      read_now(line_x ^ (64'd1 << bit_index), 0, ExpectHit);
    end
    end_scenario();
  endtask

  // Catches a snoop that misses a valid line, a pending line or an allocation still in the
  // lookup pipeline: the stale line then hits, and the version check or a due miss fails.
  task automatic scenario_snoop();
    int stale_before;
    start_scenario("cache_unit_snoop");

    // Valid lines
    for (int round = 0; round < 16; round++) begin
      longint unsigned base;
      int              first;
      int              len;
      base = region(1) + round * PageLines;
      read_now(base, PageLines - 1, ExpectMiss);
      first = $urandom_range(PageLines - 1, 0);
      len   = $urandom_range(PageLines - 1 - first, 0);
      write_lines(base + first, len, $urandom_range(3, 0));
      wait_idle();
      if (first > 0) read_now(base, first - 1, ExpectHit);
      read_now(base + first, len, ExpectMiss);
      if (first + len < PageLines - 1)
        read_now(base + first + len + 1, PageLines - 2 - first - len, ExpectHit);
    end
    $display("%s: valid lines done", scenario);

    // Pending lines, whose memory read took the data before the write
    for (int round = 0; round < 16; round++) begin
      longint unsigned base;
      int              held;
      int              first;
      int              len;
      base = region(2) + round * PageLines;
      held = push_read(base, PageLines - 1, ExpectMiss, 1'b1, 1'b1, -1, 1'b1);
      wait_memory(held);
      first = $urandom_range(PageLines - 1, 0);
      len   = $urandom_range(PageLines - 1 - first, 0);
      write_lines(base + first, len);
      while (write_queue.size() != 0 || snoop_busy) @(negedge clk);
      reads[held].hold = 1'b0;
      wait_idle();
      read_now(base + first, len, ExpectMiss);
      if (first > 0) read_now(base, first - 1, ExpectHit);
    end
    $display("%s: pending lines done", scenario);

    // Writes landing a few cycles after a read of the same lines is accepted
    stale_before = scenario_stale_fills;
    ar_gap_pct = 0;
    mem_ar_ready_pct = 100;
    for (int round = 0; round < 96; round++) begin
      longint unsigned base;
      int              handle;
      int              len;
      base = region(3) + round * 8;
      len = $urandom_range(3, 0);
      mem_latency_min = 1 + round % 5;
      mem_latency_max = 1 + round % 5 + 20;
      handle = push_read(base, len, ExpectMiss);
      while (reads[handle].accepted < 0) @(negedge clk);
      repeat (round % 24) @(negedge clk);
      write_lines(base + $urandom_range(len, 0), $urandom_range(1, 0));
      wait_idle();
      read_now(base, len);
    end
    $display("%s: writes near allocations done, %0d memory beats older than a completed write",
             scenario, scenario_stale_fills - stale_before);
    if (scenario_stale_fills == stale_before) fail("no fill was older than a completed write");

    // Random reads and writes over a small footprint
    default_timing();
    for (int k = 0; k < 1500; k++) begin
      longint unsigned base;
      int              len;
      base = region(4) + $urandom_range(Lines - 1, 0);
      len = $urandom_range(
          PageLines - 1 - (base % PageLines) < 7 ? PageLines - 1 - (base % PageLines) : 7, 0);
      void'(push_read(base, len));
      if ($urandom_range(9, 0) == 0) begin
        base = region(4) + $urandom_range(Lines - 1, 0);
        write_lines(
            base, $urandom_range(
            PageLines - 1 - (base % PageLines) < 15 ? PageLines - 1 - (base % PageLines) : 15, 0),
            $urandom_range(3, 0));
      end
      while (ar_queue.size() > 2 || write_queue.size() > 2) @(negedge clk);
    end
    end_scenario();
  endtask

  // Catches an invalidate, unpin, clear or disable that acts late or not at all: old lines then
  // hit, pinned lines stay, counters keep counting, or a disabled cache serves or counts reads.
  task automatic scenario_commands();
    longint unsigned window;
    start_scenario("cache_unit_commands");

    // Invalidate while idle
    read_pages(region(1), Lines, ExpectMiss);
    wait_idle();
    read_pages(region(1), Lines, ExpectHit);
    wait_idle();
    invalidate(1'b0);
    read_pages(region(1), Lines, ExpectMiss);
    check_counters(0);

    // Clear while idle, then exact counts
    clear_counters();
    check_counters(0);
    read_pages(region(1), Lines, ExpectHit);
    wait_idle();
    read_pages(region(2), Lines / 2, ExpectMiss);
    check_counters(0);
    $display("%s: invalidate and clear while idle done", scenario);

    // No-allocate and lookup-free reads
    read_pages(region(3), Lines / 2, ExpectMiss, 1'b1, 1'b0);
    wait_idle();
    read_pages(region(3), Lines / 2, ExpectMiss, 1'b1, 1'b0);
    wait_idle();
    read_pages(region(3), Lines / 2, ExpectMiss);
    wait_idle();
    read_pages(region(3), Lines / 2, ExpectHit, 1'b1, 1'b0);
    read_pages(region(3), Lines / 2, ExpectMiss, 1'b0, 1'b0);
    wait_idle();
    read_pages(region(3), Lines / 2, ExpectHit);
    check_counters(0);
    $display("%s: no-allocate and lookup-free reads done", scenario);

    // Disable while idle: reads pass, nothing is allocated, nothing old is served after
    set_enable(1'b0);
    read_pages(region(3), Lines / 2, ExpectMiss);
    wait_idle();
    read_pages(region(4), Lines / 2, ExpectMiss);
    wait_idle();
    set_enable(1'b1);
    read_pages(region(3), Lines / 2, ExpectMiss);
    read_pages(region(4), Lines / 2, ExpectMiss);
    check_counters(0);

    // Unpin: lines stay valid as ordinary lines, then streaming evicts them
    invalidate(1'b0);
    clear_counters();
    window = region(5);
    pin_three_ways(window);
    pulse(1'b0, 1'b1, 1'b0);
    set_window(0, window, 3 * Sets, 1'b0);
    read_pages(window, 3 * Sets, ExpectHit);
    wait_idle();
    for (int round = 0; round < 6; round++) begin
      read_pages(region(6) + round * Lines, Sets, ExpectMiss);
      wait_idle();
    end
    read_pages(window, 3 * Sets, ExpectMiss);
    check_counters(0);
    $display("%s: unpin done", scenario);

    // Pin overflow: a window of four lines a set pins three and counts the fourth; the window
    // leaves out the first and last line, so two sets count none
    invalidate(1'b0);
    clear_counters();
    set_window(1, region(7) + 1, 4 * Sets - 2);
    for (int w = 0; w < 4; w++) begin
      read_pages(region(7) + w * Sets, Sets, ExpectMiss);
      wait_idle();
    end
    check_counters(Sets - 2);
    read_pages(region(7), 4 * Sets, ExpectHit);
    wait_idle();

    // Pending pinned lines count toward the three as valid ones do
    invalidate(1'b0);
    clear_counters();
    read_pages(region(7), 4 * Sets, ExpectMiss);
    check_counters(Sets - 2);
    set_window(1, region(7), 4 * Sets, 1'b0);
    pulse(1'b0, 1'b1, 1'b0);
    wait_idle();
    $display("%s: pin overflow done", scenario);

    // A window across the top of the address space wraps; a window of no lines pins nothing
    invalidate(1'b0);
    clear_counters();
    set_window(2, (64'd1 << (AddrW - 6)) - Sets, 2 * Sets);
    set_window(3, region(9), 0);
    read_pages((64'd1 << (AddrW - 6)) - Sets, Sets, ExpectMiss);
    read_pages(0, Sets, ExpectMiss);
    read_pages(region(9), Sets, ExpectMiss);
    wait_idle();
    for (int round = 0; round < 6; round++) begin
      read_pages(region(10) + round * Lines, Sets, ExpectMiss);
      wait_idle();
    end
    read_pages((64'd1 << (AddrW - 6)) - Sets, Sets, ExpectHit);
    read_pages(0, Sets, ExpectHit);
    read_pages(region(9), Sets, ExpectMiss);
    check_counters(0);
    set_window(2, 0, 0, 1'b0);
    set_window(3, 0, 0, 1'b0);
    pulse(1'b0, 1'b1, 1'b0);
    $display("%s: wrapping and empty windows done", scenario);

    // Every command in mid-traffic
    invalidate(1'b0);
    for (int k = 0; k < 2500; k++) begin
      longint unsigned base;
      int              len;
      int              action;
      base = region(8) + $urandom_range(Lines - 1, 0);
      len = $urandom_range(
          PageLines - 1 - (base % PageLines) < 7 ? PageLines - 1 - (base % PageLines) : 7, 0);
      void'(push_read(base, len));
      action = $urandom_range(599, 0);
      if (action < 2) begin
        invalidate();
      end else if (action < 4) begin
        set_enable(1'b0);
        counts_exact = 1'b0;
        repeat ($urandom_range(40, 0)) @(negedge clk);
        set_enable(1'b1);
      end else if (action < 6) begin
        pulse(1'b0, 1'b1, 1'b0);
      end else if (action < 8) begin
        pulse(1'b0, 1'b0, 1'b1);
        counts_exact = 1'b0;
      end else if (action == 8) begin
        generation++;
        pulse(1'b1, 1'b1, 1'b1);
        counts_exact = 1'b0;
      end else if (action == 9) begin
        set_window($urandom_range(PinWindows - 1, 0), region(8) + $urandom_range(Lines - 1, 0),
                   $urandom_range(Lines, 1), $urandom_range(1, 0));
      end else if (action < 22) begin
        base = region(8) + $urandom_range(Lines - 1, 0);
        write_lines(
            base, $urandom_range(
            PageLines - 1 - (base % PageLines) < 15 ? PageLines - 1 - (base % PageLines) : 15, 0));
      end
      while (ar_queue.size() > 2 || write_queue.size() > 2) @(negedge clk);
    end
    wait_idle();
    $display("%s: commands in mid-traffic done", scenario);
    end_scenario();
  endtask

  // Catches faults that need a mix: partial hits, errors on fills, windows and snoops under
  // random timing, counters over a long run, and reset in mid-traffic.
  task automatic scenario_random(int count);
    longint unsigned hot;
    int              span;
    int              cold_pct;
    start_scenario("cache_unit_random");
    hot = region(1);
    mem_err_pct = 1;
    span = Lines / 2;
    for (int k = 0; k < count; k++) begin
      longint unsigned base;
      int              len;
      int              pick;
      bit              lookup;
      bit              alloc;
      if (k % 500 == 0) begin
        ar_gap_pct = $urandom_range(50, 0);
        mem_ar_ready_pct = $urandom_range(100, 30);
        mem_r_gap_pct = $urandom_range(40, 0);
        mem_latency_min = $urandom_range(20, 1);
        mem_latency_max = mem_latency_min + $urandom_range(200, 0);
        span = Lines / 4 << $urandom_range(3, 0);
        cold_pct = $urandom_range(2, 0) * 8;
        id_span = 4 << 2 * $urandom_range(3, 0);
        mem_newest_first = $urandom_range(3, 0) == 0;
      end
      pick = $urandom_range(99, 0);
      base = pick >= cold_pct ? hot + $urandom_range(span - 1, 0) :
          region(2) + $urandom_range(64 * Lines - 1, 0);
      pick = $urandom_range(99, 0);
      len = pick < 60 ? $urandom_range(3, 0) :
          pick < 90 ? $urandom_range(15, 0) : $urandom_range(63, 0);
      if (len > PageLines - 1 - (base % PageLines)) len = PageLines - 1 - (base % PageLines);
      lookup = $urandom_range(19, 0) != 0;
      alloc  = $urandom_range(9, 0) != 0;
      void'(push_read(base, len, ExpectAny, lookup, alloc));
      pick = $urandom_range(999, 0);
      if (pick < 20) begin
        base = hot + $urandom_range(span - 1, 0);
        write_lines(
            base, $urandom_range(
            PageLines - 1 - (base % PageLines) < 15 ? PageLines - 1 - (base % PageLines) : 15, 0),
            $urandom_range(3, 0));
      end else if (pick < 25) begin
        set_window($urandom_range(PinWindows - 1, 0), hot + $urandom_range(span - 1, 0),
                   $urandom_range(Lines / 8, 1), $urandom_range(1, 0));
      end else if (pick < 30) begin
        pulse(1'b0, 1'b1, 1'b0);
      end else if (pick < 31) begin
        invalidate();
      end
      while (ar_queue.size() > 3 || write_queue.size() > 2) @(negedge clk);
    end
    wait_idle();
    check_counters();
    $display("%s: random traffic done, %0d hit beats", scenario, tb_hit_beats);

    // Reset in mid-traffic, then every line misses once
    for (int k = 0; k < 200; k++) begin
      longint unsigned base;
      base = hot + $urandom_range(2 * Lines - 1, 0);
      void'(push_read(base, 0));
      if (k % 20 == 0) write_lines(hot + $urandom_range(2 * Lines - 1, 0), 0);
      while (ar_queue.size() > 3) @(negedge clk);
    end
    repeat ($urandom_range(20, 0)) @(negedge clk);
    reset_dut($urandom_range(5, 1));
    set_enable(1'b1);
    mem_err_pct = 0;
    read_pages(hot, 2 * Lines, ExpectMiss);
    wait_idle();
    read_pages(hot, 2 * Lines, ExpectAny);
    end_scenario();
  endtask

  // Murphi counterexamples, each replayed at the cache's ports

  // A beat of a read that does not own a pending line must not fill it or free it. Read B of X
  // allocates nothing and holds old data, X is written and snooped, read A of X then allocates
  // it; B's beat returns first, with OKAY or SLVERR, and A's beat fills X. The second half runs
  // with three ways of every set pinned, where a read of Z in X's set must find no way.
  task automatic scenario_cex_fill_owner();
    start_scenario("cache_unit_cex_fill_owner");
    for (int round = 0; round < 32; round++) begin
      longint unsigned line_x;
      longint unsigned line_z;
      int              owner;
      int              other;
      if (round == 16) begin
        invalidate(1'b0);
        pin_three_ways(region(1));
      end
      line_x = region(2) + (round * 3) % Sets;
      line_z = region(3) + (round * 3) % Sets;
      other = push_read(line_x, 0, ExpectMiss, 1'b1, 1'b0, -1, 1'b1,
                        round % 2 ? AxiRespSlverr : AxiRespOkay);
      wait_memory(other);
      write_lines(line_x, 0);
      while (write_queue.size() != 0 || snoop_busy) @(negedge clk);
      owner = push_read(line_x, 0, ExpectMiss, 1'b1, 1'b1, -1, 1'b1, AxiRespOkay);
      wait_memory(owner);
      reads[other].hold = 1'b0;
      wait_read(other);
      read_now(line_z, 0, ExpectMiss);
      reads[owner].hold = 1'b0;
      wait_read(owner);
      read_now(line_x, 0, ExpectHit);
      read_now(line_z, 0, round < 16 ? ExpectHit : ExpectMiss);
    end
    end_scenario();
  endtask

  // A line filled from memory after its write was issued and before it landed must not survive
  // the write's response, whether its fill ended before the snoop or was still in flight
  task automatic scenario_cex_snoop_at_response();
    start_scenario("cache_unit_cex_snoop_at_response");
    for (int round = 0; round < 32; round++) begin
      longint unsigned line;
      int              first;
      line  = region(2) + round;
      first = push_read(line, 0, ExpectMiss, 1'b1, 1'b1, -1, round % 2);
      wait_memory(first);
      if (round % 2 == 0) wait_read(first);
      write_lines(line, 0);
      while (write_queue.size() != 0 || snoop_busy) @(negedge clk);
      reads[first].hold = 1'b0;
      wait_idle();
      read_now(line, 0, ExpectMiss);
      read_now(line, 0, ExpectHit);
    end
    end_scenario();
  endtask

  // A snoop during a long burst's lookup of a line the burst has not yet looked up. The line
  // must end up new or dropped, whichever side of the write the memory read fell.
  task automatic scenario_cex_memory_before_lookup();
    start_scenario("cache_unit_cex_memory_before_lookup");
    mem_ar_ready_pct = 100;
    mem_latency_min  = 1;
    mem_latency_max  = 4;
    for (int round = 0; round < 32; round++) begin
      longint unsigned base;
      longint unsigned line;
      int              handle;
      invalidate(1'b0);
      base   = region(2) + round * PageLines;
      line   = base + PageLines - 1 - (round % 8) * 4;
      handle = push_read(base, PageLines - 1, ExpectMiss);
      while (reads[handle].accepted < 0) @(negedge clk);
      repeat (round % 16) @(negedge clk);
      write_lines(line, 0);
      wait_idle();
      read_now(line, 0);
      read_now(base, PageLines - 1);
    end
    end_scenario();
  endtask

  // A snoop or an invalidate of a line of a miss that has already gone to memory, before the
  // lookup reaches the line. Memory read the line before the write, so the line must be allocated
  // dropped or not at all, and its next read must miss. The lines before it fill as usual.
  task automatic scenario_cex_snoop_before_lookup();
    int stale_before;
    start_scenario("cache_unit_cex_snoop_before_lookup");
    ar_gap_pct = 0;
    mem_ar_ready_pct = 100;
    stale_before = scenario_stale_fills;
    for (int round = 0; round < 48; round++) begin
      longint unsigned base;
      longint unsigned line;
      int              handle;
      base   = region(2) + round * PageLines;
      line   = base + 16 + (round * 7) % (PageLines - 18);
      handle = push_read(base, PageLines - 1, ExpectMiss);
      wait_memory(handle);
      if (round % 4 == 3) begin
        generation++;
        pulse(1'b1, 1'b0, 1'b0);
      end else begin
        write_lines(line, round % 3);
      end
      wait_idle();
      read_now(line, 0, ExpectMiss);
      if (round % 4 != 3) read_now(base, int'(line - base) - 1, ExpectHit);
    end
    $display("%s: %0d memory beats older than a completed write", scenario,
             scenario_stale_fills - stale_before);
    if (scenario_stale_fills == stale_before) fail("no fill was older than a completed write");
    if (scenario_early_ars == 0) fail("no read reached memory before the end of its lookup");
    end_scenario();
  endtask

  // Hits wait on the fourth way of pinned sets while a miss of those sets needs a way; the miss
  // must not take it
  task automatic scenario_cex_queued_hit_victim();
    int filler[$];
    int held  [$];
    int late;
    start_scenario("cache_unit_cex_queued_hit_victim");
    late = 0;
    pin_three_ways(region(1));
    for (int round = 0; round < 4; round++) begin
      longint unsigned row_a;
      longint unsigned row_b;
      row_a = region(2) + round * Lines;
      row_b = region(3) + round * Lines;
      read_now(row_a, PageLines - 1);
      read_now(row_a, PageLines - 1, ExpectHit);
      crowd_memory(region(5) + round * CrowdReads * PageLines, filler);
      void'(push_read(row_a, PageLines - 1, ExpectHit));
      held.delete();
      held.push_back(push_read(row_b, PageLines - 1, ExpectMiss, 1'b1, 1'b1, -1, 1'b1));
      mark(row_a, held[0]);
      for (int k = 0; k < 2; k++)
      held.push_back(push_read(row_a, PageLines - 1, ExpectAny, 1'b1, 1'b1, -1, 1'b1));
      release_after_lookup(held);
      wait_idle();
      $display("%s: round %0d, %0d hit beats of row A after row B's first fill", scenario, round,
               marked_beats);
      if (marked_beats == 0) fail("no hit of row A left after row B's first fill");
      late += marked_beats;
      mark(0);
      marked_beats = 0;
      default_timing();
    end
    $display("%s: %0d hit beats of row A after row B's first fill", scenario, late);
    end_scenario();
  endtask

  // An invalid way with hits waiting on it must not be taken by the next miss of its set. Row A
  // is invalidated or snooped once its first hit beat is out, and a miss of A's sets with a fast
  // fill follows; every hit beat of A must still carry A's data.
  task automatic scenario_cex_queued_hit_invalidated();
    int filler[$];
    int held  [$];
    int late;
    start_scenario("cache_unit_cex_queued_hit_invalidated");
    late = 0;

    // As the counterexample: one valid way a set, a long hit behind memory beats, then the
    // invalidate or a snoop of the page's last line, and a one-line miss in that line's set
    for (int round = 0; round < 8; round++) begin
      longint unsigned row_a;
      longint unsigned line_z;
      int              hit;
      int              miss;
      invalidate(1'b0);
      row_a  = region(2) + round * Lines;
      line_z = region(3) + round * Lines + PageLines - 1;
      read_now(row_a, PageLines - 1, ExpectMiss);
      crowd_memory(region(11) + round * CrowdReads * PageLines, filler);
      hit = push_read(row_a, PageLines - 1, ExpectHit);
      while (reads[hit].beats == 0) @(negedge clk);
      if (round % 2 == 0) begin
        invalidate();
      end else begin
        write_lines(row_a + PageLines - 1, 0);
        while (write_queue.size() != 0 || snoop_busy) @(negedge clk);
      end
      miss = push_read(line_z, 0, ExpectMiss);
      mark(row_a, miss);
      wait_idle();
      $display("%s: round %0d, %0d hit beats of row A after the miss's first fill", scenario,
               round, marked_beats);
      if (marked_beats == 0) fail("no hit of row A left after the miss's first fill");
      late += marked_beats;
      mark(0);
      marked_beats = 0;
      default_timing();
    end

    // Longer waits: row A holds the first half of a page's sets with pending lines in their other
    // three ways, and hits on row H in the other half of the sets delay A's hits
    for (int round = 0; round < 8; round++) begin
      longint unsigned row_a;
      longint unsigned row_b;
      longint unsigned row_h;
      int              first_a;
      int              row_b_read;
      invalidate(1'b0);
      row_a = region(2) + round * Lines;
      row_b = region(3) + round * Lines;
      row_h = region(4) + round * Lines + PageLines / 2;
      read_now(row_a, PageLines / 2 - 1, ExpectMiss);
      read_now(row_h, PageLines / 2 - 1, ExpectMiss);
      held.delete();
      for (int w = 0; w < 3; w++) begin
        held.push_back(
            push_read(
            region(6 + w) + round * Lines, PageLines / 2 - 1, ExpectMiss, 1'b1, 1'b1, -1, 1'b1));
      end
      foreach (held[k]) wait_memory(held[k]);
      crowd_memory(region(11) + round * CrowdReads * PageLines, filler);
      void'(push_read(row_h, PageLines / 2 - 1, ExpectHit));
      first_a = push_read(row_a, PageLines / 2 - 1, ExpectHit);
      void'(push_read(row_a, PageLines / 2 - 1));
      while (reads[first_a].beats == 0) @(negedge clk);
      invalidate();
      row_b_read = push_read(row_b, PageLines / 2 - 1, ExpectMiss);
      mark(row_a, row_b_read);
      wait_read(row_b_read);
      release_reads(held);
      wait_idle();
      $display("%s: round %0d, %0d hit beats of row A after row B's first fill", scenario,
               8 + round, marked_beats);
      if (marked_beats == 0) fail("no hit of row A left after row B's first fill");
      late += marked_beats;
      mark(0);
      marked_beats = 0;
      default_timing();
    end
    $display("%s: %0d hit beats of row A after the competing fills", scenario, late);
    end_scenario();
  endtask

  // A hit on X and, in the next cycle, a miss of Z in X's set with X's way the pseudo-LRU victim
  // before the hit: the miss must see the hit, take another way and leave X's data for the hit
  task automatic scenario_cex_forwarding();
    int filler[$];
    start_scenario("cache_unit_cex_forwarding");
    ar_gap_pct = 0;
    mem_ar_ready_pct = 100;

    // Two misses of one line a cycle apart allocate it once
    for (int round = 0; round < 4; round++) begin
      invalidate(1'b0);
      for (int w = 0; w < 3; w++)
      read_now(region(2 + w) + round * Lines, PageLines - 1, ExpectMiss);
      for (int s = 0; s < PageLines; s++) begin
        void'(push_read(region(5) + round * Lines + s, 0, ExpectMiss));
        void'(push_read(region(5) + round * Lines + s, 0));
      end
      wait_idle();
      for (int w = 0; w < 3; w++) read_now(region(2 + w) + round * Lines, PageLines - 1, ExpectHit);
      read_now(region(5) + round * Lines, PageLines - 1, ExpectHit);
    end

    // Ways 0 to 3 filled in order leave way 0 the victim; a hit on it moves the victim to way 2
    for (int round = 0; round < 4; round++) begin
      longint unsigned row[4];
      longint unsigned row_z;
      invalidate(1'b0);
      for (int w = 0; w < 4; w++) begin
        row[w] = region(6 + w) + round * Lines;
        read_now(row[w], PageLines - 1, ExpectMiss);
      end
      row_z = region(10) + round * Lines;
      crowd_memory(region(11) + round * CrowdReads * PageLines, filler);
      for (int s = 0; s < PageLines; s++) begin
        void'(push_read(row[0] + s, 0, ExpectHit));
        void'(push_read(row_z + s, 0, ExpectMiss));
      end
      wait_idle();
      default_timing();
      ar_gap_pct = 0;
      mem_ar_ready_pct = 100;
      for (int w = 0; w < 4; w++) if (w != 2) read_now(row[w], PageLines - 1, ExpectHit);
      read_now(row_z, PageLines - 1, ExpectHit);
      read_now(row[2], PageLines - 1, ExpectMiss);
    end
    end_scenario();
  endtask

  // A snoop or an invalidate a few cycles after a one-line read is accepted must drop the read's
  // allocation while it is still in the lookup pipeline. Memory holds the read's old data until
  // the snoop or invalidate is done, and in the last rounds answers at once as in the
  // counterexample.
  task automatic scenario_cex_snoop_in_pipeline();
    int stale_before;
    start_scenario("cache_unit_cex_snoop_in_pipeline");
    ar_gap_pct = 0;
    mem_ar_ready_pct = 100;
    mem_latency_min = 0;
    mem_latency_max = 0;
    stale_before = scenario_stale_fills;
    for (int round = 0; round < 160; round++) begin
      longint unsigned line;
      int              handle;
      bit              held;
      held   = round < 120;
      line   = region(2) + round;
      handle = push_read(line, 0, ExpectMiss, 1'b1, 1'b1, -1, held);
      while (reads[handle].accepted < 0) @(negedge clk);
      repeat (held ? round % 12 : round % 5) @(negedge clk);
      if ((held ? round / 12 : round / 5) % 2 == 0) begin
        write_lines(line, 0);
        while (write_queue.size() != 0 || snoop_busy) @(negedge clk);
      end else begin
        generation++;
        pulse(1'b1, 1'b0, 1'b0);
      end
      wait_memory(handle);
      reads[handle].hold = 1'b0;
      wait_idle();
      read_now(line, 0);
    end
    if (scenario_stale_fills == stale_before) fail("no fill was older than a completed write");
    end_scenario();
  endtask

  // The owner's fill of a line dropped by a snoop or an invalidate must leave it invalid
  task automatic scenario_cex_drop();
    start_scenario("cache_unit_cex_drop");
    for (int round = 0; round < 32; round++) begin
      longint unsigned line;
      int              owner;
      line  = region(2) + round;
      owner = push_read(line, 0, ExpectMiss, 1'b1, 1'b1, -1, 1'b1);
      wait_memory(owner);
      if (round % 2 == 0) begin
        write_lines(line, 0);
        while (write_queue.size() != 0 || snoop_busy) @(negedge clk);
      end else begin
        invalidate();
      end
      reads[owner].hold = 1'b0;
      wait_read(owner);
      read_now(line, 0, ExpectMiss);
    end
    end_scenario();
  endtask

  // A set never has four pinned ways: the fourth window line is allocated unpinned and counted,
  // and a stream through the set replaces only that line
  task automatic scenario_cex_pin_limit();
    start_scenario("cache_unit_cex_pin_limit");
    set_window(0, region(1), 4 * Sets);
    read_pages(region(1), 4 * Sets, ExpectMiss);
    check_counters(Sets);
    read_pages(region(2), Sets, ExpectMiss);
    wait_idle();
    read_pages(region(1), 3 * Sets, ExpectHit);
    read_pages(region(1) + 3 * Sets, Sets, ExpectMiss);
    end_scenario();
  endtask


  // Three pinned ways of every set and a valid fourth: a stream of allocating misses takes only
  // the fourth way, and the pinned lines still hit with no memory read
  task automatic scenario_cex_pinned_victim();
    start_scenario("cache_unit_cex_pinned_victim");
    pin_three_ways(region(1));
    set_window(0, region(1), 3 * Sets, 1'b0);
    read_pages(region(2), Sets, ExpectMiss);
    wait_idle();
    for (int round = 0; round < 6; round++) begin
      read_pages(region(3) + round * Lines, Sets, ExpectMiss);
      wait_idle();
    end
    read_pages(region(1), 3 * Sets, ExpectHit);
    end_scenario();
  endtask

  // A pending way is never a victim: with three ways pinned and the fourth pending, a miss of
  // another address allocates nothing, and the owner's fill still makes its line valid
  task automatic scenario_cex_pending_victim();
    start_scenario("cache_unit_cex_pending_victim");
    pin_three_ways(region(1));
    for (int round = 0; round < 16; round++) begin
      longint unsigned line_x;
      longint unsigned line_z;
      int              owner;
      line_x = region(2) + (round * 5) % Sets;
      line_z = region(3) + (round * 5) % Sets;
      owner  = push_read(line_x, 0, ExpectMiss, 1'b1, 1'b1, -1, 1'b1);
      wait_memory(owner);
      read_now(line_z, 0, ExpectMiss);
      reads[owner].hold = 1'b0;
      wait_read(owner);
      read_now(line_x, 0, ExpectHit);
      read_now(line_z, 0, ExpectMiss);
    end
    end_scenario();
  endtask

  // A memory that answers faster than the lookup. A page read leaves at its first line that is
  // not valid, and its beats must wait at the port until its last line is looked up, so that
  // each beat fills the way its line was given or none. The pages have absent lines first, last
  // or throughout, and are read again to check what was filled.
  task automatic scenario_r_hold();
    start_scenario("cache_unit_r_hold");
    ar_gap_pct = 0;
    mem_ar_ready_pct = 100;
    mem_r_gap_pct = 0;
    mem_latency_min = 0;
    mem_latency_max = 2;
    for (int round = 0; round < 48; round++) begin
      longint unsigned base;
      int              split;
      base  = region(2) + round * PageLines;
      split = $urandom_range(PageLines - 1, 1);
      case (round % 3)
        1: read_now(base + split, PageLines - 1 - split, ExpectMiss);
        2: read_now(base, split - 1, ExpectMiss);
        default: ;
      endcase
      void'(push_read(base, PageLines - 1, ExpectMiss));
      void'(push_read(region(3) + round, 0, ExpectMiss));
      wait_idle();
      read_now(base, PageLines - 1, ExpectHit);
    end
    $display("%s: longest RREADY hold %0d cycles", scenario, scenario_mem_stall);
    if (scenario_early_ars == 0) fail("no read reached memory before the end of its lookup");
    if (scenario_mem_stall < PageLines / 2) fail("no memory beat was held for the lookup");
    end_scenario();
  endtask

  // A scenario runs when named in the comma-separated list, under all, or under cex when it
  // replays a counterexample
  function automatic bit selected(string which, string name);
    bit chosen;
    int start;
    chosen = which == "all" || (which == "cex" && name.substr(0, 3) == "cex_");
    start  = 0;
    for (int k = 0; k <= which.len(); k++) begin
      if (k == which.len() || which[k] == ",") begin
        if (which.substr(start, k - 1) == name) chosen = 1'b1;
        start = k + 1;
      end
    end
    if (chosen) scenarios_run++;
    return chosen;
  endfunction

  // Run the scenarios named by +scenario (all when absent)
  initial begin
    string which;
    int    count;
    cycle = 0;
    errors = 0;
    generation = 0;
    reset_count = 0;
    enable_seen = -1;
    scenario = "setup";
    scenario_start = 0;

    // Start reset with a falling edge, which a two-state random start would otherwise lack
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("scenario=%s", which)) which = "all";
    if (!$value$plusargs("reads=%d", count)) count = 4000;
    trace = $test$plusargs("trace");
    scenarios_run = 0;
    if (selected(which, "queued_hit_pinned")) scenario_queued_hit_pinned();
    if (selected(which, "duplicate_slverr")) scenario_duplicate_slverr();
    if (selected(which, "back_to_back")) scenario_back_to_back();
    if (selected(which, "snoop")) scenario_snoop();
    if (selected(which, "commands")) scenario_commands();
    if (selected(which, "random")) scenario_random(count);
    if (selected(which, "r_hold")) scenario_r_hold();
    if (selected(which, "cex_fill_owner")) scenario_cex_fill_owner();
    if (selected(which, "cex_snoop_at_response")) scenario_cex_snoop_at_response();
    if (selected(which, "cex_memory_before_lookup")) scenario_cex_memory_before_lookup();
    if (selected(which, "cex_snoop_before_lookup")) scenario_cex_snoop_before_lookup();
    if (selected(which, "cex_queued_hit_invalidated")) scenario_cex_queued_hit_invalidated();
    if (selected(which, "cex_queued_hit_victim")) scenario_cex_queued_hit_victim();
    if (selected(which, "cex_forwarding")) scenario_cex_forwarding();
    if (selected(which, "cex_snoop_in_pipeline")) scenario_cex_snoop_in_pipeline();
    if (selected(which, "cex_drop")) scenario_cex_drop();
    if (selected(which, "cex_pending_victim")) scenario_cex_pending_victim();
    if (selected(which, "cex_pin_limit")) scenario_cex_pin_limit();
    if (selected(which, "cex_pinned_victim")) scenario_cex_pinned_victim();
    if (scenarios_run == 0) begin
      $error("no scenario named %s", which);
      errors++;
    end
    if (errors == 0) $display("PASS: cache unit test, %0d lines", Cfg.cache_lines);
    else $error("FAIL: cache unit test, %0d errors", errors);
    $finish;
  end

endmodule
