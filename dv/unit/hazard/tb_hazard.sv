// Hazard table testbench

module tb_hazard #(
    parameter int unsigned Entries = 256,
    parameter int unsigned Places  = 64,
    parameter int unsigned IndexW  = 64
);

  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned CountW = $clog2(Places + 1);
  localparam int unsigned Watchdog = 2_000_000;

  // Data of an index: its place in the batch, then its place among the indices of its entry
  typedef struct packed {
    logic [31:0] seq;
    logic [7:0]  ordinal;
  } seq_t;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              in_valid = 1'b0;
  logic              in_ready;
  logic [IndexW-1:0] in_index = '0;
  seq_t              in_data = '0;
  logic              out_valid;
  logic              out_ready = 1'b0;
  logic [EntryW-1:0] out_entry;
  seq_t              out_data;
  logic              out_woken;
  logic              release_valid = 1'b0;
  logic [EntryW-1:0] release_entry = '0;
  logic [CountW-1:0] parked;
  logic              idle;

  always #1 clk = ~clk;

  cur_update_hazard #(
      .Entries(Entries),
      .Places (Places),
      .IndexW (IndexW),
      .data_t (seq_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .in_valid_i     (in_valid),
      .in_ready_o     (in_ready),
      .in_index_i     (in_index),
      .in_data_i      (in_data),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready),
      .out_entry_o    (out_entry),
      .out_data_o     (out_data),
      .out_woken_o    (out_woken),
      .release_valid_i(release_valid),
      .release_entry_i(release_entry),
      .parked_o       (parked),
      .idle_o         (idle)
  );

  // Ownership properties of the formal proof, checked here at full size
  bind cur_update_hazard cur_hazard_own_props #(
      .Entries (Entries),
      .Places  (Places),
      .IndexW  (IndexW),
      .OrdinalW(8),
      .DataW   ($bits(data_t))
  ) u_own_props (.*);

  // Entry polynomials of the table sizes under test, with their top term
  function automatic int polynomial_of(int unsigned width);
    case (width)
      2: return 'b111;
      3: return 'b1011;
      8: return 'h11d;
      default: begin
        $fatal(1, "no entry polynomial for %0d-bit entries", width);
        return 0;
      end
    endcase
  endfunction

  // Entry of an index, written from the rule: the index modulo the polynomial over GF(2), as the
  // sum of x^b mod p over the index's set bits b
  function automatic int entry_of(logic [IndexW-1:0] index);
    int power = 1;
    int entry = 0;
    for (int unsigned b = 0; b < IndexW; b++) begin
      if (index[b]) entry ^= power;
      power <<= 1;
      if (power >> EntryW) power ^= polynomial_of(EntryW);
    end
    return entry;
  endfunction

  // Scoreboard state
  int                  waiting     []   [$];
  bit                  owned       [];
  int                  ordinals    [];
  longint              release_at  [];
  int                  sent;
  int                  claimed;
  int                  released;
  int                  woken_count;
  int                  max_parked;
  int                  full_cycles;
  int                  errors;
  longint              cycle;
  logic   [IndexW-1:0] batch       [$ ];

  // Test settings
  int                  phase_mode;
  int                  latency_min;
  int                  latency_max;
  int                  in_rate;
  int                  out_rate;

  // Rows of a phase: distinct, colliding, one hot row, or a mix
  function automatic logic [IndexW-1:0] pick_index(int mode, int position);
    logic [IndexW-1:0] index;
    case (mode)
      0: index = IndexW'(position);
      1: begin
        // Rows that all take the entry of 5, because the hash is linear over GF(2)
        index = IndexW'($urandom_range(0, 7)) << EntryW;
        index ^= IndexW'(entry_of(index) ^ 5);
      end
      2: index = IndexW'(42);
      default: begin
        if ($urandom_range(0, 15) == 0) index = IndexW'(7);
        else if ($urandom_range(0, 2) == 0) index = IndexW'({$urandom, $urandom}) & IndexW'(255);
        else index = IndexW'({$urandom, $urandom});
      end
    endcase
    return index;
  endfunction

  // Drive the index stream between clock edges, where in_ready has settled
  task automatic drive_batch(int count, int mode);
    @(negedge clk);
    for (int position = 0; position < count; position++) begin
      logic [IndexW-1:0] index;
      index = pick_index(mode, position);
      while ($urandom_range(0, 99) >= in_rate) @(negedge clk);
      in_valid = 1'b1;
      in_index = index;
      in_data  = '{seq: sent, ordinal: 8'(ordinals[entry_of(index)])};
      ordinals[entry_of(index)]++;
      while (!in_ready) @(negedge clk);
      waiting[entry_of(index)].push_back(sent);
      batch.push_back(index);
      sent++;
      @(negedge clk);
      in_valid = 1'b0;
    end
  endtask

  // Take claims and check them against the rules, then release one due entry a cycle
  always @(posedge clk) begin
    int due;
    if (rst_n) begin
      cycle <= cycle + 1;
      if (out_valid && out_ready) begin
        int e;
        e = int'(out_entry);
        if (waiting[e].size() == 0) begin
          $error("claim of entry %0d with no index waiting", e);
          errors++;
        end else if (out_data.seq != waiting[e][0]) begin
          $error("entry %0d claimed by index %0d, oldest waiting is %0d", e, out_data.seq,
                 waiting[e][0]);
          errors++;
        end else begin
          void'(waiting[e].pop_front());
        end
        if (owned[e]) begin
          $error("entry %0d claimed while owned", e);
          errors++;
        end
        if (entry_of(batch[out_data.seq]) != e) begin
          $error("index %0d claimed entry %0d, its entry is %0d", out_data.seq, e, entry_of(
                 batch[out_data.seq]));
          errors++;
        end
        owned[e] = 1'b1;
        release_at[e] = cycle + longint'($urandom_range(latency_min, latency_max));
        claimed++;
        woken_count += int'(out_woken);
      end
      if (release_valid) begin
        owned[release_entry] = 1'b0;
        released++;
      end
      if (int'(parked) > max_parked) max_parked = int'(parked);
      if (int'(parked) == Places) full_cycles++;

      // Release the lowest due entry, as a write response would
      due = -1;
      for (int e = 0; e < int'(Entries); e++) begin
        if (due < 0 && owned[e] && release_at[e] <= cycle) due = e;
      end
      release_valid <= (due >= 0);
      if (due >= 0) begin
        release_entry <= EntryW'(due);
        release_at[due] = 64'h7FFF_FFFF_FFFF_FFFF;
      end
    end
    out_ready <= ($urandom_range(0, 99) < out_rate);
  end

  // Wait until every index was claimed and released
  task automatic drain(string name);
    longint start;
    start = cycle;
    while (claimed != sent || released != claimed || !idle) begin
      @(posedge clk);
      if (cycle - start > Watchdog) begin
        $error("%s: stuck with %0d sent, %0d claimed, %0d released", name, sent, claimed, released);
        errors++;
        return;
      end
    end
    for (int e = 0; e < int'(Entries); e++) begin
      if (waiting[e].size() != 0) begin
        $error("%s: entry %0d still has %0d waiting", name, e, waiting[e].size());
        errors++;
      end
    end
  endtask

  task automatic run_phase(string name, int count, int mode, int lat_min, int lat_max, int rate_in,
                           int rate_out);
    longint start;
    int first_sent;
    int first_woken;
    latency_min = lat_min;
    latency_max = lat_max;
    in_rate     = rate_in;
    out_rate    = rate_out;
    max_parked  = 0;
    full_cycles = 0;
    start       = cycle;
    first_sent  = sent;
    first_woken = woken_count;
    drive_batch(count, mode);
    drain(name);
    $display(
        "[%s] %0d indices in %0d cycles, %0d woken from the store, %0d parked at most, full for %0d cycles",
        name, sent - first_sent, cycle - start, woken_count - first_woken, max_parked, full_cycles);
  endtask

  initial begin
    waiting = new[Entries];
    owned = new[Entries];
    ordinals = new[Entries];
    release_at = new[Entries];
    for (int e = 0; e < int'(Entries); e++) begin
      owned[e] = 1'b0;
      ordinals[e] = 0;
      release_at[e] = 64'h7FFF_FFFF_FFFF_FFFF;
    end
    sent = 0;
    claimed = 0;
    released = 0;
    woken_count = 0;
    errors = 0;
    cycle = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Distinct rows at full rate: one index a cycle
    begin
      longint start;
      start = cycle;
      run_phase("distinct", Entries, 0, 400, 400, 100, 100);
      if (cycle - start > Entries + 400 + 40) begin
        $error("distinct rows took %0d cycles", cycle - start);
        errors++;
      end
    end

    run_phase("collide", 600, 1, 1, 40, 80, 70);
    run_phase("same_row", 300, 2, 1, 12, 100, 60);
    run_phase("full_store", 3 * Places, 2, 200, 300, 100, 100);
    if (max_parked != Places) begin
      $error("the parked store never filled (%0d of %0d)", max_parked, Places);
      errors++;
    end
    run_phase("mixed", 4000, 3, 1, 300, 90, 80);
    run_phase("mixed_slow", 2000, 3, 100, 500, 100, 50);

    if (errors == 0) $display("PASS: hazard table, %0d indices", sent);
    else $error("FAIL: hazard table, %0d errors", errors);
    $finish;
  end

endmodule
