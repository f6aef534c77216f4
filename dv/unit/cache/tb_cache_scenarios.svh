// Hot-row cache unit scenarios

  // Fill three ways of every set with lines of an enabled pin window
  task automatic pin_three_ways(longint unsigned base);
    set_window(0, base, 3 * Sets);
    read_pages(base, 3 * Sets, ExpectMiss);
    wait_idle();
    read_pages(base, 3 * Sets, ExpectHit);
    check_counters(0);
  endtask

  // Hold lookup-free reads at memory, so that their beats crowd the R path once released
  task automatic hold_filler(longint unsigned base, int reads, ref int handles[$]);
    for (int k = 0; k < reads; k++) begin
      handles.push_back(push_read(base + k * PageLines, PageLines - 1, ExpectMiss, 1'b0, 1'b0, -1,
                                  1'b1));
    end
    foreach (handles[k]) wait_memory(handles[k]);
  endtask

  task automatic release_reads(ref int handles[$]);
    foreach (handles[k]) reads[handles[k]].hold = 1'b0;
  endtask

  // Catches a way reused while hit reads of it are still queued: the queued hit then returns the
  // new line's data, which the data check sees as the wrong line. Also catches a pinned line
  // evicted by unpinned traffic, which then misses.
  task automatic scenario_queued_hit_pinned();
    longint unsigned window;
    int              filler[$];
    int              held[$];
    int              row_b_read;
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
        void'(push_read(window + ($urandom_range(2, 0) * Sets) + page * PageLines
                        + $urandom_range(31, 0), $urandom_range(31, 0), ExpectHit));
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
      page = $urandom_range(Sets / PageLines - 1, 0);
      row_a = region(3) + round * Lines + page * PageLines;
      row_b = region(4) + round * Lines + page * PageLines;
      read_now(row_a, PageLines - 1);
      read_now(row_a, PageLines - 1, ExpectHit);
      filler.delete();
      hold_filler(region(5) + round * 16 * PageLines, 8, filler);
      mem_r_gap_pct = 0;
      mem_lat_min = 1;
      mem_lat_max = 3;
      mem_newest_first = 1'b1;
      release_reads(filler);
      for (int w = 0; w < 3; w++) void'(push_read(window + w * Sets + page * PageLines,
                                                   PageLines - 1, ExpectHit));
      void'(push_read(row_a, PageLines - 1, ExpectHit));
      void'(push_read(row_a, PageLines - 1, ExpectHit));
      mark(row_a, push_read(row_b, PageLines - 1, ExpectMiss));
      wait_idle();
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
      page = $urandom_range(Sets / PageLines - 1, 0);
      row_a = region(6) + page * PageLines;
      row_b = region(7) + page * PageLines;
      read_now(row_a, PageLines - 1, ExpectMiss);
      read_now(row_a, PageLines - 1, ExpectHit);

      // Make the other three ways pending
      held.delete();
      for (int w = 0; w < 3; w++) begin
        held.push_back(push_read(region(8 + w) + page * PageLines, PageLines - 1, ExpectMiss,
                                 1'b1, 1'b1, -1, 1'b1));
      end
      foreach (held[k]) wait_memory(held[k]);
      filler.delete();
      hold_filler(region(11), 8, filler);
      mem_r_gap_pct = 0;
      mem_lat_min = 1;
      mem_lat_max = 3;
      mem_newest_first = 1'b1;
      release_reads(filler);

      // Invalidate or snoop row A while its hits are queued and row B is looked up
      for (int k = 0; k < 4; k++) void'(push_read(row_a, PageLines - 1));
      row_b_read = push_read(row_b, PageLines - 1, ExpectMiss);
      while (reads[row_b_read].accepted < 0) @(negedge clk);
      repeat ($urandom_range(48, 0)) @(negedge clk);
      if (round % 2 == 0) begin
        invalidate();
      end else begin
        write_lines(row_a, PageLines - 1);
        while (write_queue.size() != 0 || snoop_busy) @(negedge clk);
      end
      mark(row_a);
      wait_read(row_b_read);
      release_reads(held);
      wait_idle();
      default_timing();

      invalidated_late += marked_beats;
      mark(0);
      marked_beats = 0;

      // Fills of the dropped lines must not have been installed
      for (int w = 0; w < 3; w++) read_now(region(8 + w) + page * PageLines, PageLines - 1);
      read_now(row_a, PageLines - 1);
    end

    // Fail when no hit was still queued at the moment that mattered
    $display("%s: %0d hit beats of row A after row B's first fill, %0d after row A was dropped",
             scenario, pinned_late, invalidated_late);
    if (pinned_late == 0 || invalidated_late == 0) fail("no hit was queued across the event");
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
      other_resp = (round % 4 == 1) ? AxiRespDecerr : (round % 4 == 2) ? AxiRespOkay : AxiRespSlverr;
      owner_resp = (round % 4 == 2) ? AxiRespSlverr : (round % 4 == 3) ? AxiRespDecerr : AxiRespOkay;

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
      mem_lat_min = round < 4 ? 1 : 20;
      mem_lat_max = round < 4 ? 4 : 60;
      if (round == 4) begin
        reset_dut();
        set_enable(1'b1);
      end else begin
        invalidate(1'b0);
      end

      // Three lines of every set valid, the fourth way free
      for (int w = 0; w < 3; w++) read_pages(region(2 + w) + round * Lines + page * PageLines,
                                             PageLines, ExpectMiss);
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
      for (int w = 0; w < 3; w++) read_pages(region(2 + w) + round * Lines + page * PageLines,
                                             PageLines, ExpectHit);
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
      longint unsigned row [5];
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
      read_now(row[2 + pattern], PageLines - 1, ExpectMiss);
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
      len = $urandom_range(PageLines - 1 - first, 0);
      write_lines(base + first, len, $urandom_range(3, 0));
      wait_idle();
      if (first > 0) read_now(base, first - 1, ExpectHit);
      read_now(base + first, len, ExpectMiss);
      if (first + len < PageLines - 1) read_now(base + first + len + 1, PageLines - 2 - first - len,
                                                ExpectHit);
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
      len = $urandom_range(PageLines - 1 - first, 0);
      write_lines(base + first, len);
      while (write_queue.size() != 0 || snoop_busy) @(negedge clk);
      reads[held].hold = 1'b0;
      wait_idle();
      read_now(base + first, len, ExpectMiss);
      if (first > 0) read_now(base, first - 1, ExpectHit);
    end
    $display("%s: pending lines done", scenario);

    // Writes landing a few cycles after a read of the same lines is accepted
    stale_before = sc_stale_fills;
    ar_gap_pct = 0;
    mem_ar_ready_pct = 100;
    for (int round = 0; round < 96; round++) begin
      longint unsigned base;
      int              handle;
      int              len;
      base = region(3) + round * 8;
      len = $urandom_range(3, 0);
      mem_lat_min = 1 + round % 5;
      mem_lat_max = 1 + round % 5 + 20;
      handle = push_read(base, len, ExpectMiss);
      while (reads[handle].accepted < 0) @(negedge clk);
      repeat (round % 24) @(negedge clk);
      write_lines(base + $urandom_range(len, 0), $urandom_range(1, 0));
      wait_idle();
      read_now(base, len);
    end
    $display("%s: writes near allocations done, %0d memory beats older than a completed write",
             scenario, sc_stale_fills - stale_before);
    if (sc_stale_fills == stale_before) fail("no fill was older than a completed write");

    // Random reads and writes over a small footprint
    default_timing();
    for (int k = 0; k < 1500; k++) begin
      longint unsigned base;
      int              len;
      base = region(4) + $urandom_range(Lines - 1, 0);
      len = $urandom_range(PageLines - 1 - (base % PageLines) < 7 ? PageLines - 1 - (base % PageLines)
                                                                  : 7, 0);
      void'(push_read(base, len));
      if ($urandom_range(9, 0) == 0) begin
        base = region(4) + $urandom_range(Lines - 1, 0);
        write_lines(base, $urandom_range(PageLines - 1 - (base % PageLines) < 15
                                         ? PageLines - 1 - (base % PageLines) : 15, 0),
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
      len = $urandom_range(PageLines - 1 - (base % PageLines) < 7 ? PageLines - 1 - (base % PageLines)
                                                                  : 7, 0);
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
        gen++;
        pulse(1'b1, 1'b1, 1'b1);
        counts_exact = 1'b0;
      end else if (action == 9) begin
        set_window($urandom_range(PinWindows - 1, 0), region(8) + $urandom_range(Lines - 1, 0),
                   $urandom_range(Lines, 1), $urandom_range(1, 0));
      end else if (action < 22) begin
        base = region(8) + $urandom_range(Lines - 1, 0);
        write_lines(base, $urandom_range(PageLines - 1 - (base % PageLines) < 15
                                         ? PageLines - 1 - (base % PageLines) : 15, 0));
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
        mem_lat_min = $urandom_range(20, 1);
        mem_lat_max = mem_lat_min + $urandom_range(200, 0);
        span = Lines / 4 << $urandom_range(3, 0);
        cold_pct = $urandom_range(2, 0) * 8;
      end
      pick = $urandom_range(99, 0);
      base = pick >= cold_pct ? hot + $urandom_range(span - 1, 0)
          : region(2) + $urandom_range(64 * Lines - 1, 0);
      pick = $urandom_range(99, 0);
      len = pick < 60 ? $urandom_range(3, 0) : pick < 90 ? $urandom_range(15, 0)
          : $urandom_range(63, 0);
      if (len > PageLines - 1 - (base % PageLines)) len = PageLines - 1 - (base % PageLines);
      lookup = $urandom_range(19, 0) != 0;
      alloc = $urandom_range(9, 0) != 0;
      void'(push_read(base, len, ExpectAny, lookup, alloc));
      pick = $urandom_range(999, 0);
      if (pick < 20) begin
        base = hot + $urandom_range(span - 1, 0);
        write_lines(base, $urandom_range(PageLines - 1 - (base % PageLines) < 15
                                         ? PageLines - 1 - (base % PageLines) : 15, 0),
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

  // Run the scenarios named by +scenario (all when absent)
  initial begin
    string  which;
    int     count;
    bit     ran;
    cycle = 0;
    errors = 0;
    gen = 0;
    reset_count = 0;
    enable_seen = -1;
    scenario = "setup";
    scenario_start = 0;
    rst_n = 1'b0;
    if (!$value$plusargs("scenario=%s", which)) which = "all";
    if (!$value$plusargs("reads=%d", count)) count = 4000;
    ran = 1'b0;
    if (which == "all" || which == "queued_hit_pinned") begin
      scenario_queued_hit_pinned();
      ran = 1'b1;
    end
    if (which == "all" || which == "duplicate_slverr") begin
      scenario_duplicate_slverr();
      ran = 1'b1;
    end
    if (which == "all" || which == "back_to_back") begin
      scenario_back_to_back();
      ran = 1'b1;
    end
    if (which == "all" || which == "snoop") begin
      scenario_snoop();
      ran = 1'b1;
    end
    if (which == "all" || which == "commands") begin
      scenario_commands();
      ran = 1'b1;
    end
    if (which == "all" || which == "random") begin
      scenario_random(count);
      ran = 1'b1;
    end
    if (!ran) begin
      $error("no scenario named %s", which);
      errors++;
    end
    if (errors == 0) $display("PASS: cache unit test, %0d lines", Cfg.cache_lines);
    else $error("FAIL: cache unit test, %0d errors", errors);
    $finish;
  end
