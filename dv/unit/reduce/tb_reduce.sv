// Reducer unit testbench

module tb_reduce;

  import cur_pkg::*;
  import tb_fp_model_pkg::*;

  parameter int unsigned Lanes = 16;

  localparam cfg_t Cfg = '{
      ports: 4,
      reducers: 8,
      lanes: Lanes,
      reads: 256,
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

  localparam int unsigned L = Lanes;
  localparam int unsigned LineBits = L * FpW;
  localparam int unsigned Jobs = Cfg.jobs;
  localparam int unsigned Slots = Cfg.slots;
  localparam int unsigned AccLines = Cfg.acc_words / L;
  localparam longint unsigned WatchdogCycles = 400_000;
  localparam int unsigned IdleLimit = 2_000;

  // Clock, reset and the unit
  logic                      clk;
  logic                      rst_n;
  job_t       [    Jobs-1:0] job_table;
  logic                      line_valid;
  logic                      line_ready;
  line_t                     line;
  logic       [LineBits-1:0] line_data;
  logic                      drain_valid;
  logic                      drain_ready;
  drain_t                    drain;
  logic       [LineBits-1:0] drain_data;
  logic                      slot_free_valid;
  slot_free_t                slot_free;
  logic                      line_done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  cur_reduce #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .job_table_i      (job_table),
      .line_valid_i     (line_valid),
      .line_ready_o     (line_ready),
      .line_i           (line),
      .line_data_i      (line_data),
      .drain_valid_o    (drain_valid),
      .drain_ready_i    (drain_ready),
      .drain_o          (drain),
      .drain_data_o     (drain_data),
      .slot_free_valid_o(slot_free_valid),
      .slot_free_o      (slot_free),
      .line_done_o      (line_done)
  );

  // Adder and maximum vectors through the lane unit
  logic fp_start;
  logic fp_done;
  int   fp_errors;
  int   fp_checked;
  int   fp_model_errors;

  tb_fp_vectors #(
      .Lanes(L)
  ) u_fp_vectors (
      .clk_i         (clk),
      .start_i       (fp_start),
      .done_o        (fp_done),
      .errors_o      (fp_errors),
      .checked_o     (fp_checked),
      .model_errors_o(fp_model_errors)
  );

  // Random operands: mostly values that round, some subnormals, zeros and specials
  function automatic logic [31:0] random_value(bit specials);
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 60) return {1'($urandom), 8'($urandom_range(118, 136)), 23'($urandom)};
    if (pick < 70) return real_to_single(real'($urandom_range(0, 200)) - 100.0);
    if (pick < 78) return {1'($urandom), 8'($urandom_range(0, 2)), 23'($urandom)};
    if (pick < 84) return {1'($urandom), 31'd0};
    if (pick < 92 || !specials) return {1'($urandom), 8'($urandom_range(1, 254)), 23'($urandom)};
    if (pick < 96) return {1'($urandom), 8'hFF, 23'd0};
    return CanonNaN;
  endfunction

  // One chunk: its entries, its place and its expected partial
  class chunk_c;
    int                      win;
    int                      job;
    int                      slot;
    int                      log2_group;
    int                      dim;
    int                      lines;
    bit                      is_max;
    bit                      late_last;
    rd_kind_e                kinds         [$];
    status_e                 statuses      [$];
    int                      positions     [$];
    logic     [LineBits-1:0] rows          [$];
    int                      row_first     [$];
    int                      next_entry;
    logic     [LineBits-1:0] expect_lines  [$];
    bit                      expect_empty;
    int                      expect_count;
    bit                      expect_zeroed;
    status_e                 expect_status;
    int                      expect_pos;
    int                      drained;
    int                      row_lines;
  endclass

  // Test settings
  int     dims                 [ Jobs];
  bit     max_mode             [ Jobs];
  int     chunk_rows_min;
  int     chunk_rows_max;
  int     odd_kinds_percent;
  bit     use_specials;
  bit     late_last_allowed;
  int     gap_percent;
  int     backpressure_percent;
  int     max_active;

  // Scheduler state
  chunk_c pending              [    $];
  chunk_c active               [    $];
  chunk_c by_win               [int];
  chunk_c free_order           [    $];
  bit     slot_busy            [Slots];
  int     next_win;

  typedef struct {
    line_t               info;
    logic [LineBits-1:0] data;
  } line_item_t;

  line_item_t      driver_q          [       $];

  // Counters
  longint unsigned cycles;
  longint unsigned idle_cycles;
  int              offered;
  int              accepted_lines;
  int              stalls;
  int              early_stalls;
  int              completed;
  int              total_chunks;
  int              errors;
  int              total_errors;
  int              line_done_count;
  int              row_lines_sent;
  int              drain_owner;
  bit              accepted_flag;
  int              last_accept_cycle [AccLines];
  int              address;
  int              min_same_slot_gap;

  function automatic int lines_of(int dim);
    return (dim + L - 1) / L;
  endfunction

  function automatic int group_of(int dim);
    if (dim <= 128) return 0;
    if (dim <= 256) return 1;
    if (dim <= 512) return 2;
    return 3;
  endfunction

  // Build one chunk and its expected partial with an in-order float32 fold
  function automatic chunk_c build_chunk(int job);
    chunk_c c;
    int entries;
    int position;
    bit loaded;
    logic [LineBits-1:0] value;
    c = new();
    c.job = job;
    c.dim = dims[job];
    c.lines = lines_of(c.dim);
    c.is_max = max_mode[job];
    c.log2_group = group_of(c.dim);
    c.late_last = late_last_allowed && ($urandom_range(0, 2) == 0);
    c.win = next_win;
    next_win = (next_win + 1) % 256;
    entries = $urandom_range(chunk_rows_min, chunk_rows_max);
    position = $urandom_range(0, 3);
    for (int e = 0; e < entries; e++) begin
      rd_kind_e kind;
      status_e status;
      int pick;
      kind   = RdRow;
      status = StatusOk;
      pick   = $urandom_range(0, 99);
      if (pick < odd_kinds_percent) begin
        unique case ($urandom_range(
            0, 3
        ))
          0: kind = RdZero;
          1: begin
            kind   = RdErr;
            status = ($urandom_range(0, 1) != 0) ? StatusOutOfRange : StatusReadError;
          end
          2: status = StatusReadError;
          default: kind = (e == entries - 1) ? RdEnd : RdZero;
        endcase
      end
      // An all-padding chunk is one end entry
      if (entries == 1 && odd_kinds_percent != 0 && $urandom_range(0, 9) == 0) begin
        kind   = RdEnd;
        status = StatusOk;
      end
      c.kinds.push_back(kind);
      c.statuses.push_back(status);
      c.positions.push_back(position);
      c.row_first.push_back(c.rows.size());
      if (kind == RdRow) begin
        for (int li = 0; li < c.lines; li++) begin
          value = '0;
          for (int lane = 0; lane < L; lane++) begin
            if (li * L + lane < c.dim) value[lane*32+:32] = random_value(use_specials);
          end
          c.rows.push_back(value);
        end
      end
      position += $urandom_range(1, 3);
    end

    loaded = 1'b0;
    c.expect_count = 0;
    c.expect_zeroed = 1'b0;
    c.expect_status = StatusOk;
    c.expect_pos = 0;
    for (int e = 0; e < c.kinds.size(); e++) begin
      if (c.statuses[e] != StatusOk && c.expect_status == StatusOk) begin
        c.expect_status = c.statuses[e];
        c.expect_pos = c.positions[e];
      end
      if (c.kinds[e] == RdRow || c.kinds[e] == RdZero) begin
        c.expect_count++;
        if (c.kinds[e] == RdZero) c.expect_zeroed = 1'b1;
        for (int li = 0; li < c.lines; li++) begin
          value = (c.kinds[e] == RdRow) ? c.rows[c.row_first[e]+li] : '0;
          if (!loaded) begin
            c.expect_lines.push_back(value);
          end else begin
            for (int lane = 0; lane < L; lane++) begin
              c.expect_lines[li][lane*32+:32] = c.is_max ?
                  model_max(c.expect_lines[li][lane*32+:32], value[lane*32+:32]) :
                  model_add(c.expect_lines[li][lane*32+:32], value[lane*32+:32]);
            end
          end
        end
        loaded = 1'b1;
      end
    end
    c.expect_empty = !loaded;
    return c;
  endfunction

  // Give waiting chunks an aligned free slot group
  task automatic start_chunks();
    while (pending.size() != 0 && active.size() < max_active) begin
      chunk_c c;
      int size;
      int found;
      c = pending[0];
      size = 1 << c.log2_group;
      found = -1;
      for (int base = 0; base < Slots && found < 0; base += size) begin
        bit free;
        free = 1'b1;
        for (int s = base; s < base + size; s++) if (slot_busy[s]) free = 1'b0;
        if (free) found = base;
      end
      if (found < 0) break;
      for (int s = found; s < found + size; s++) slot_busy[s] = 1'b1;
      c.slot = found;
      void'(pending.pop_front());
      active.push_back(c);
      by_win[c.win] = c;
    end
  endtask

  // Queue every line of the next entry, round-robin over active chunks
  task automatic schedule_row();
    chunk_c c;
    int e;
    bit last_entry;
    line_item_t item;
    int count;
    if (active.size() == 0) return;
    c = active.pop_front();
    e = c.next_entry;
    last_entry = (e == c.kinds.size() - 1);
    count = (c.kinds[e] == RdRow || c.kinds[e] == RdZero) ? c.lines : 1;
    for (int li = 0; li < count; li++) begin
      item.info = '0;
      item.info.kind = c.kinds[e];
      item.info.line = LineW'(li);
      item.info.row_last = (li == count - 1);
      item.info.chunk_last = last_entry && (!c.late_last || li == count - 1);
      // A read error may show only on the row's later lines
      item.info.status = (li == count - 1 || $urandom_range(0, 1) != 0) ? c.statuses[e] : StatusOk;
      item.info.slot = SlotW'(c.slot);
      item.info.win = WinW'(c.win);
      item.info.job = JobW'(c.job);
      item.info.pos = InChunkW'(c.positions[e]);
      if (c.kinds[e] == RdRow) begin
        item.data = c.rows[c.row_first[e]+li];
        row_lines_sent++;
      end else if (c.kinds[e] == RdZero) begin
        item.data = '0;
        row_lines_sent++;
      end else begin
        // No-row entries carry no data; send noise to show it is ignored
        item.data = {L{32'($urandom)}};
      end
      driver_q.push_back(item);
    end
    c.next_entry++;
    if (c.next_entry != c.kinds.size()) active.push_back(c);
  endtask

  // Drive lines on the falling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      line_valid  <= 1'b0;
      drain_ready <= 1'b0;
    end else begin
      if (accepted_flag) begin
        void'(driver_q.pop_front());
        accepted_flag = 1'b0;
        line_valid = 1'b0;
      end
      start_chunks();
      if (driver_q.size() == 0) schedule_row();
      if (!line_valid && driver_q.size() != 0 && $urandom_range(0, 99) >= gap_percent) begin
        line_valid = 1'b1;
        line       = driver_q[0].info;
        line_data  = driver_q[0].data;
      end
      drain_ready = ($urandom_range(0, 99) >= backpressure_percent);
    end
  end

  // Check one drained line against its chunk
  task automatic check_drain();
    chunk_c c;
    if (!by_win.exists(int'(drain.win))) begin
      $error("drain for unknown window %0d", drain.win);
      errors++;
      return;
    end
    c = by_win[int'(drain.win)];
    if (drain_owner >= 0 && drain_owner != int'(drain.win)) begin
      $error("drain of window %0d interleaved with window %0d", drain.win, drain_owner);
      errors++;
    end
    drain_owner = drain.last ? -1 : int'(drain.win);
    if (c.expect_empty) begin
      if (!drain.empty || !drain.last || drain.count != 0 || drain.status != c.expect_status) begin
        $error("window %0d: expected one empty record, got empty %0b last %0b count %0d", c.win,
               drain.empty, drain.last, drain.count);
        errors++;
      end
    end else begin
      if (drain.empty || int'(drain.line) != c.drained ||
          drain.last != (c.drained == c.lines - 1)) begin
        $error("window %0d: line %0d (last %0b, empty %0b), expected line %0d of %0d", c.win,
               drain.line, drain.last, drain.empty, c.drained, c.lines);
        errors++;
      end else if (drain_data !== c.expect_lines[c.drained]) begin
        errors++;
        for (int lane = 0; lane < L; lane++) begin
          if (drain_data[lane*32+:32] !== c.expect_lines[c.drained][lane*32+:32]) begin
            $error("window %0d line %0d lane %0d: got %h, expected %h", c.win, c.drained, lane,
                   drain_data[lane*32+:32], c.expect_lines[c.drained][lane*32+:32]);
            break;
          end
        end
      end
    end
    if (drain.last) begin
      if (int'(drain.count) != c.expect_count || drain.zeroed != c.expect_zeroed ||
          drain.status != c.expect_status ||
          (c.expect_status != StatusOk && int'(drain.error_pos) != c.expect_pos)) begin
        $error("window %0d: count %0d zeroed %0b status %0h pos %0d, expected %0d %0b %0h %0d",
               c.win, drain.count, drain.zeroed, drain.status, drain.error_pos, c.expect_count,
               c.expect_zeroed, c.expect_status, c.expect_pos);
        errors++;
      end
      free_order.push_back(c);
    end
    c.drained++;
  endtask

  // Check a returned slot group
  task automatic check_slot_free();
    chunk_c c;
    if (free_order.size() == 0) begin
      $error("slot_free with no finished chunk");
      errors++;
      return;
    end
    c = free_order.pop_front();
    if (int'(slot_free.slot) != c.slot || int'(slot_free.log2_group) != c.log2_group) begin
      $error("slot_free slot %0d group %0d, expected %0d %0d", slot_free.slot,
             slot_free.log2_group, c.slot, c.log2_group);
      errors++;
    end
    for (int s = c.slot; s < c.slot + (1 << c.log2_group); s++) slot_busy[s] = 1'b0;
    by_win.delete(c.win);
    completed++;
  endtask

  // Sample handshakes on the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycles++;
      idle_cycles++;
      if (line_valid) begin
        offered++;
        address = line.slot * (SlotWords / L) + line.line;
        if (line_ready) begin
          accepted_flag = 1'b1;
          accepted_lines++;
          idle_cycles = 0;
          if (line.kind == RdRow || line.kind == RdZero) begin
            if (last_accept_cycle[address] >= 0 &&
                int'(cycles) - last_accept_cycle[address] < min_same_slot_gap) begin
              min_same_slot_gap = int'(cycles) - last_accept_cycle[address];
            end
            last_accept_cycle[address] = int'(cycles);
          end
        end else begin
          stalls++;
          // A stall is due only while the same accumulator line is in the pipeline
          if (last_accept_cycle[address] < 0 || int'(cycles) - last_accept_cycle[address] >= 6) begin
            early_stalls++;
          end
        end
      end
      if (drain_valid && drain_ready) begin
        idle_cycles = 0;
        check_drain();
      end
      if (slot_free_valid) check_slot_free();
      if (line_done) line_done_count++;
      if (cycles > WatchdogCycles || idle_cycles > IdleLimit) begin
        $error("watchdog: no progress after %0d cycles (%0d of %0d chunks done)", cycles,
               completed, total_chunks);
        $finish;
      end
    end
  end

  // Run one configuration to completion, or reset it in mid-traffic after some chunks
  task automatic run_case(input string name, input int chunks, input int reset_after = 0);
    rst_n = 1'b0;
    line_valid = 1'b0;
    accepted_flag = 1'b0;
    pending.delete();
    active.delete();
    by_win.delete();
    free_order.delete();
    driver_q.delete();
    foreach (slot_busy[s]) slot_busy[s] = 1'b0;
    foreach (last_accept_cycle[s]) last_accept_cycle[s] = -1;
    min_same_slot_gap = 1 << 30;
    for (int j = 0; j < Jobs; j++) begin
      job_table[j] = '0;
      job_table[j].desc.dim = DimW'(dims[j]);
      job_table[j].desc.pool = max_mode[j] ? PoolMax : PoolSum;
    end
    cycles = 0;
    idle_cycles = 0;
    offered = 0;
    accepted_lines = 0;
    stalls = 0;
    early_stalls = 0;
    completed = 0;
    errors = 0;
    line_done_count = 0;
    row_lines_sent = 0;
    drain_owner = -1;
    total_chunks = chunks;
    for (int i = 0; i < chunks; i++) pending.push_back(build_chunk($urandom_range(0, Jobs - 1)));
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    if (reset_after != 0) begin
      wait (completed >= reset_after);
      @(posedge clk);
      #2 rst_n = 1'b0;
      $display("%s: reset after %0d of %0d chunks, %0d lines accepted", name, completed, chunks,
               accepted_lines);
      total_errors += errors;
      return;
    end
    wait (completed == total_chunks);
    repeat (4) @(posedge clk);
    if (line_done_count != row_lines_sent) begin
      $error("%s: %0d line_done pulses for %0d row lines", name, line_done_count, row_lines_sent);
      errors++;
    end
    $display(
        "%s: %0d chunks, %0d lines in %0d cycles with a line offered, %0d interlock and %0d other stalls, %0d errors",
        name, completed, accepted_lines, offered, stalls - early_stalls, early_stalls, errors);
    total_errors += errors;
  endtask

  task automatic set_jobs(input int dim0, input int dim1, input int dim2, input int dim3,
                          input bit max0, input bit max1, input bit max2, input bit max3);
    dims[0] = dim0;
    dims[1] = dim1;
    dims[2] = dim2;
    dims[3] = dim3;
    max_mode[0] = max0;
    max_mode[1] = max1;
    max_mode[2] = max2;
    max_mode[3] = max3;
  endtask

  task automatic plain_traffic();
    odd_kinds_percent = 0;
    use_specials = 1'b0;
    late_last_allowed = 1'b0;
    gap_percent = 0;
    backpressure_percent = 0;
    max_active = Slots;
    chunk_rows_min = 1;
  endtask

  // Full input rate: every slot group busy with equal chunks gives one line a cycle
  task automatic full_rate_case(input int dim, input int chunks, input int rows_max);
    string name;
    plain_traffic();
    set_jobs(dim, dim, dim, dim, 1'b0, 1'b0, 1'b0, 1'b0);
    chunk_rows_min = 24;
    chunk_rows_max = 24;
    name = $sformatf("steady D=%0d", dim);
    run_case(name, Slots >> group_of(dim));
    if (stalls != 0 || accepted_lines != offered) begin
      $error("%s: %0d lines took %0d cycles, expected one a cycle", name, accepted_lines, offered);
      total_errors++;
    end

    // Random chunk lengths: a stall is allowed only while the same line is in the pipeline
    chunk_rows_min = 1;
    chunk_rows_max = rows_max;
    name = $sformatf("full rate D=%0d", dim);
    run_case(name, chunks);
    if (early_stalls != 0) begin
      $error("%s: %0d stalls with no pending write to the same line", name, early_stalls);
      total_errors++;
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    total_errors = 0;
    rst_n = 1'b0;
    fp_start = 1'b0;
    line_valid = 1'b0;
    drain_ready = 1'b0;
    next_win = 0;

    // Adder and maximum vectors, bit-exact
    $display("tb_reduce: lanes %0d, seed %0d", L, seed);
    fp_start = 1'b1;
    wait (fp_done);
    if (fp_errors != 0 || fp_model_errors != 0 || fp_checked == 0) total_errors++;

    // Full rate at the four dimensions
    full_rate_case(1, 96, 16);
    full_rate_case(16, 96, 16);
    full_rate_case(64, 48, 16);
    full_rate_case(1024, 6, 6);

    // Interlock: one chunk at a time must wait for its own write-back
    plain_traffic();
    max_active = 1;
    chunk_rows_max = 12;
    set_jobs(16, 1, 16, 1, 1'b0, 1'b0, 1'b1, 1'b1);
    run_case("interlock D=16/1", 16);
    if (stalls == 0 || min_same_slot_gap < 6) begin
      $error("interlock: %0d stalls, shortest same-slot gap %0d cycles", stalls, min_same_slot_gap);
      total_errors++;
    end
    set_jobs(64, 48, 64, 48, 1'b0, 1'b1, 1'b0, 1'b1);
    run_case("interlock D=64/48", 16);

    // Maximum with NaN, infinities and signed zeros
    plain_traffic();
    use_specials   = 1'b1;
    chunk_rows_max = 10;
    set_jobs(64, 17, 1, 1024, 1'b1, 1'b1, 1'b1, 1'b1);
    run_case("max specials", 40);

    // Mixed entries, late chunk ends, gaps and drain backpressure
    for (int round = 0; round < 3; round++) begin
      plain_traffic();
      odd_kinds_percent = 25;
      use_specials = (round == 2);
      late_last_allowed = 1'b1;
      gap_percent = 20;
      backpressure_percent = 30;
      chunk_rows_max = 20;
      unique case (round)
        0: set_jobs(1, 37, 200, 16, 1'b0, 1'b1, 1'b0, 1'b0);
        1: set_jobs(1024, 64, 513, 130, 1'b0, 1'b0, 1'b1, 1'b0);
        default: set_jobs(16, 100, 1, 300, 1'b1, 1'b0, 1'b0, 1'b1);
      endcase
      run_case($sformatf("mixed %0d", round), 80);
    end

    // Reset in mid-traffic, then a clean run must see no trace of it
    plain_traffic();
    odd_kinds_percent = 25;
    late_last_allowed = 1'b1;
    backpressure_percent = 30;
    chunk_rows_max = 20;
    set_jobs(64, 1, 300, 16, 1'b0, 1'b1, 1'b0, 1'b0);
    run_case("reset in traffic", 60, 7);
    run_case("after reset", 40);

    if (total_errors == 0) begin
      $display("tb_reduce: PASS");
    end else begin
      $error("tb_reduce: FAIL with %0d errors", total_errors);
    end
    $finish;
  end

  // Overall time limit
  initial begin
    #(longint'(WatchdogCycles) * 40);
    $error("watchdog: simulation time limit");
    $finish;
  end

endmodule
