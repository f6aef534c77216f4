// Update unit testbench

module tb_update #(
    parameter int unsigned Dim     = 16,
    parameter bit          Adagrad = 1'b0,
    parameter int unsigned Pool    = 0,
    parameter bit          Bf16    = 1'b0,
    parameter int unsigned Latency = 60,
    parameter bit          Perf    = 1'b0,
    parameter int unsigned Skew    = 0
);

  import cur_pkg::*;
  import cur_update_pkg::*;

  localparam cfg_t Cfg = CfgTraining;
  localparam int unsigned Rows = Perf ? 2048 : 48;
  localparam logic [63:0] TableBase = 64'h0001_0000 + 64'(Skew);
  localparam logic [63:0] GradBase = 64'h0010_0020;
  localparam logic [63:0] StateBase = 64'h0020_0000;
  localparam int unsigned RowStride = 4 * Dim + 64;
  localparam int unsigned GradStride = 4 * Dim + 8;
  localparam int unsigned Watchdog = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  job_t   [Cfg.jobs-1:0] job_table;
  logic   [Cfg.jobs-1:0] abort = '0;
  logic                  bwd_valid = 1'b0;
  logic                  bwd_ready;
  bwd_t                  bwd;
  logic                  rd_valid;
  logic                  rd_ready = 1'b0;
  rd_t                   rd;
  logic                  beat_valid;
  logic                  beat_ready;
  beat_t                 beat;
  logic   [RowDataW-1:0] beat_data;
  logic                  wcmd_valid;
  logic                  wcmd_ready = 1'b0;
  wcmd_t                 wcmd;
  logic                  wdata_valid;
  logic                  wdata_ready = 1'b0;
  wdata_t                wdata;
  logic                  wresp_valid;
  wresp_t                wresp;
  logic                  done_valid;
  logic                  done_ready = 1'b1;
  done_t                 done;

  cur_update #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .job_table_i   (job_table),
      .abort_i       (abort),
      .bwd_valid_i   (bwd_valid),
      .bwd_ready_o   (bwd_ready),
      .bwd_i         (bwd),
      .rd_valid_o    (rd_valid),
      .rd_ready_i    (rd_ready),
      .rd_o          (rd),
      .beat_valid_i  (beat_valid),
      .beat_ready_o  (beat_ready),
      .beat_i        (beat),
      .beat_data_i   (beat_data),
      .port_r_valid_i(1'b0),
      .port_r_ready_i(1'b0),
      .port_r_error_i(1'b0),
      .wcmd_valid_o  (wcmd_valid),
      .wcmd_ready_i  (wcmd_ready),
      .wcmd_o        (wcmd),
      .wdata_valid_o (wdata_valid),
      .wdata_ready_i (wdata_ready),
      .wdata_o       (wdata),
      .wresp_valid_i (wresp_valid),
      .wresp_i       (wresp),
      .done_valid_o  (done_valid),
      .done_ready_i  (done_ready),
      .done_o        (done)
  );

  // Memory of bytes and the reference image
  logic [7:0] mem[longint];
  logic [7:0] ref_mem[longint];
  longint cycle = 0;
  int errors = 0;

  // Word access to the memory (image 0) or the reference (image 1)
  function automatic logic [31:0] read32(int image, longint addr);
    logic [31:0] word;
    for (int b = 0; b < 4; b++) begin
      if (image == 0) word[8*b+:8] = mem.exists(addr + b) ? mem[addr+b] : 8'h00;
      else word[8*b+:8] = ref_mem.exists(addr + b) ? ref_mem[addr+b] : 8'h00;
    end
    return word;
  endfunction

  function automatic void write32(int image, longint addr, logic [31:0] word);
    for (int b = 0; b < 4; b++) begin
      if (image == 0) mem[addr+b] = word[8*b+:8];
      else ref_mem[addr+b] = word[8*b+:8];
    end
  endfunction

  // Binary32 operations, each rounded once
  function automatic logic [31:0] f_mul(logic [31:0] a, logic [31:0] b);
    return $shortrealtobits(shortreal'($bitstoshortreal(a) * $bitstoshortreal(b)));
  endfunction

  function automatic logic [31:0] f_add(logic [31:0] a, logic [31:0] b);
    return $shortrealtobits(shortreal'($bitstoshortreal(a) + $bitstoshortreal(b)));
  endfunction

  function automatic logic [31:0] f_div(logic [31:0] a, logic [31:0] b);
    return $shortrealtobits(shortreal'($bitstoshortreal(a) / $bitstoshortreal(b)));
  endfunction

  function automatic logic [31:0] f_sqrt(logic [31:0] a);
    return $shortrealtobits(shortreal'($sqrt($bitstoshortreal(a))));
  endfunction

  function automatic logic [31:0] f_value(int k);
    return $shortrealtobits(shortreal'(k) / 8.0);
  endfunction

  // Read port: reads return in issue order after a fixed latency
  typedef struct {
    rd_t    rd;
    longint due;
  } pending_rd_t;

  pending_rd_t reads          [$];
  int          beat_index = 0;

  // Stall the ports at random, except in a throughput run
  always @(negedge clk) begin
    rd_ready    = Perf || ($urandom_range(0, 3) != 0);
    wcmd_ready  = Perf || ($urandom_range(0, 3) != 0);
    wdata_ready = Perf || ($urandom_range(0, 3) != 0);
  end

  // Count updates in flight: entries that hold a claim
  int in_flight_peak = 0;

  always @(posedge clk) begin
    if ($countones(u_dut.u_hazard.busy_q) > in_flight_peak) begin
      in_flight_peak = $countones(u_dut.u_hazard.busy_q);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rd_valid && rd_ready) begin
      reads.push_back('{rd: rd, due: cycle + Latency});
    end
  end

  always @(negedge clk) begin
    beat_valid = 1'b0;
    if (reads.size() != 0 && reads[0].due <= cycle) begin
      rd_t r;
      longint base;
      r = reads[0].rd;
      base = longint'(r.addr) + 64 * beat_index;
      beat_valid = 1'b1;
      beat = '0;
      beat.kind = RdRow;
      beat.row_first = r.row_first && (beat_index == 0);
      beat.row_last = r.row_last && (beat_index == int'(r.len));
      beat.offset = r.offset;
      beat.slot = r.slot;
      beat.win = r.win;
      beat.job = r.job;
      beat.bag = r.bag;
      beat.status = faulty(base, base + 63, 1'b0) ? StatusReadError : StatusOk;
      for (int b = 0; b < 64; b++) begin
        beat_data[8*b+:8] = mem.exists(base + b) ? mem[base+b] : 8'h00;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_valid && beat_ready) begin
      if (beat_index == int'(reads[0].rd.len)) begin
        beat_index = 0;
        void'(reads.pop_front());
      end else begin
        beat_index++;
      end
    end
  end

  // Write port: hold each write until its response, or a random cycle before it, and answer in
  // any order
  typedef struct {
    wresp_t resp;
    longint due;
    int     serial;
    bit     early;
    longint visible;
  } pending_wr_t;

  typedef struct {
    int         serial;
    longint     addr;
    logic [7:0] value;
  } staged_byte_t;

  wcmd_t        cmds             [$];
  int           data_index = 0;
  pending_wr_t  resps            [$];
  staged_byte_t staged           [$];
  int           write_serial = 0;

  function automatic void apply_write(int serial);
    staged_byte_t keep[$];
    foreach (staged[i]) begin
      if (staged[i].serial == serial) mem[staged[i].addr] = staged[i].value;
      else keep.push_back(staged[i]);
    end
    staged = keep;
  endfunction


  // Expect the poison bit on a row's W beats from its first failing read beat on, and one beat
  // earlier when an element straddles the line boundary. State words are never poisoned.
  int poisoned_beats = 0;

  function automatic void check_poison(wcmd_t c, longint line, logic poison);
    longint first;
    longint last;
    longint reach;
    bit     expected;
    bit     straddle;
    first = longint'(c.addr);
    last = first + longint'(c.bytes) - 1;
    straddle = (c.tag[WrTagW-1-:2] == WrTagRow) && (first % (Bf16 ? 2 : 4) != 0);
    reach = straddle ? line + 64 : line;
    expected = 1'b0;
    if (c.tag[WrTagW-1-:2] == WrTagRow) begin
      for (longint l = first & ~longint'(63); l <= reach && l <= last; l += 64) begin
        if (faulty(l, l + 63, 1'b0)) expected = 1'b1;
      end
    end
    if (poison !== expected) begin
      $error("W beat at %h of the write at %h: poison %b, expected %b", line, first, poison,
             expected);
      errors++;
    end
    if (poison) poisoned_beats++;
  endfunction

  always @(posedge clk) begin
    if (wcmd_valid && wcmd_ready) cmds.push_back(wcmd);
    if (wdata_valid && wdata_ready) begin
      wcmd_t  c;
      longint first;
      longint last;
      longint line;
      if (cmds.size() == 0) begin
        $error("write data before its command");
        errors++;
      end else begin
        c = cmds[0];
        first = longint'(c.addr);
        last = first + longint'(c.bytes) - 1;
        line = (first & ~longint'(63)) + 64 * data_index;
        check_poison(c, line, wdata.poison);
        for (int b = 0; b < 64; b++) begin
          if (!wdata.poison && line + b >= first && line + b <= last)
            staged.push_back('{serial: write_serial, addr: line + b, value: wdata.data[8*b+:8]});
        end
        if (wdata.last) begin
          if (line + 63 < last) begin
            $error("write of %0d bytes ended early", c.bytes);
            errors++;
          end
          begin
            pending_wr_t p;
            p.resp = '{tag: c.tag, err: faulty(first, last, 1'b1)};
            p.due = cycle + $urandom_range(5, 80);
            p.serial = write_serial;
            p.early = $urandom_range(0, 1) == 1;
            p.visible = cycle + $urandom_range(0, p.due - cycle);
            resps.push_back(p);
          end
          write_serial++;
          void'(cmds.pop_front());
          data_index = 0;
        end else begin
          data_index++;
        end
      end
    end
  end

  // Check that no write command is raised after the first failing read beat of a job, and
  // none for a row or state word whose first read beat failed
  bit     read_failed = 1'b0;
  longint failed_at = 0;
  bit     wcmd_held = 1'b0;

  always @(posedge clk) begin
    if (beat_valid && beat.status == StatusReadError && !read_failed) begin
      read_failed = 1'b1;
      failed_at   = cycle;
    end
    if (wcmd_valid && !wcmd_held) begin
      if (read_failed && cycle > failed_at) begin
        $error("write command at %h raised %0d cycles after a failing read beat", wcmd.addr,
               cycle - failed_at);
        errors++;
      end
      if (faulty(longint'(wcmd.addr), longint'(wcmd.addr) | longint'(63), 1'b0)) begin
        $error("write command at %h whose read failed", wcmd.addr);
        errors++;
      end
    end
    wcmd_held = wcmd_valid && !wcmd_ready;
  end

  // Make early writes visible at their cycle
  always @(negedge clk) begin
    foreach (resps[i]) begin
      if (resps[i].early && resps[i].visible <= cycle) begin
        apply_write(resps[i].serial);
        resps[i].early = 1'b0;
      end
    end
  end

  always @(negedge clk) begin
    wresp_valid = 1'b0;
    if (resps.size() != 0) begin
      int pick;
      pick = $urandom_range(0, resps.size() - 1);
      if (resps[pick].due <= cycle) begin
        apply_write(resps[pick].serial);
        wresp_valid = 1'b1;
        wresp = resps[pick].resp;
        resps.delete(pick);
      end
    end
  end

  // Ordered sum of squares: chunks of 16 elements, then pairwise level by level in chunk order
  function automatic logic [31:0] ordered_sum(logic [31:0] g[]);
    logic [31:0] level[$];
    logic [31:0] next [$];
    for (int j = 0; j < Dim; j++) begin
      if (j % 16 == 0) level.push_back(f_mul(g[j], g[j]));
      else level[$] = f_add(level[$], f_mul(g[j], g[j]));
    end
    while (level.size() > 1) begin
      next.delete();
      for (int k = 0; k + 1 < level.size(); k += 2) next.push_back(f_add(level[k], level[k+1]));
      if (level.size() % 2 == 1) next.push_back(level[$]);
      level = next;
    end
    return level[0];
  endfunction

  // Reference update of one position, in batch order
  function automatic void apply_update(int bag, longint index, logic [31:0] weight, int count);
    logic [31:0] scale;
    logic [31:0] g[];
    logic [31:0] sum;
    logic [31:0] rate;
    longint row;
    g = new[Dim];
    scale = (Pool == PoolWeighted) ?
        weight : ((Pool == PoolMean) ? f_div(32'h3F80_0000, $shortrealtobits(shortreal'(count))) :
                  32'h3F80_0000);
    for (int j = 0; j < Dim; j++) begin
      g[j] = f_mul(scale, read32(1, longint'(GradBase) + bag * GradStride + 4 * j));
    end
    rate = job_table[0].desc.lr;
    if (Adagrad) begin
      logic [31:0] state;
      sum   = ordered_sum(g);
      state = read32(1, longint'(StateBase) + 4 * index);
      state = f_add(state, f_mul(sum, f_div(32'h3F80_0000, $shortrealtobits(shortreal'(Dim)))));
      write32(1, longint'(StateBase) + 4 * index, state);
      rate = f_div(job_table[0].desc.lr, f_add(f_sqrt(state), job_table[0].desc.eps));
    end
    row = longint'(TableBase) + index * RowStride;
    for (int j = 0; j < Dim; j++) begin
      logic [31:0] v;
      if (Bf16) begin
        v = {read32(1, row + 2 * j) [15:0], 16'h0000};
        v = f_add(v, f_mul(rate, g[j]) ^ 32'h8000_0000);
        write16(1, row + 2 * j, to_bf16(v));
      end else begin
        v = read32(1, row + 4 * j);
        v = f_add(v, f_mul(rate, g[j]) ^ 32'h8000_0000);
        write32(1, row + 4 * j, v);
      end
    end
  endfunction

  // Round binary32 to BF16, nearest even, with the canonical NaN
  function automatic logic [15:0] to_bf16(logic [31:0] v);
    if (v[30:23] == 8'hFF && v[22:0] != 0) return 16'h7FC0;
    return v[31:16] + 16'((v[15:0] > 16'h8000) || (v[15:0] == 16'h8000 && v[16]));
  endfunction

  function automatic void write16(int image, longint addr, logic [15:0] half);
    for (int b = 0; b < 2; b++) begin
      if (image == 0) mem[addr+b] = half[8*b+:8];
      else ref_mem[addr+b] = half[8*b+:8];
    end
  endfunction

  // Faults: byte ranges whose reads or writes fail
  typedef struct {
    longint first;
    longint last;
    bit     write;
  } fault_t;

  fault_t faults[$];
  longint forced_rows[int] = '{20: 11, 25: 13, 30: 17, 35: 19, 40: 21};

  function automatic bit faulty(longint first, longint last, bit write);
    foreach (faults[k]) begin
      if (faults[k].write == write && first <= faults[k].last && last >= faults[k].first)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // One index position of a job
  typedef struct {
    bwd_t entry;
    bit   update;
  } position_t;

  position_t last_positions[$];
  longint    sent_cycles;

  // Send one job, then apply the reference updates before its stop and check its record.
  // Expected status and stop: exact gives the stop in advance, otherwise the record decides it
  // within the kinds allowed.
  task automatic run_job(string name, int bags, int max_len, int hot, int oob_at, int err_at,
                         int abort_at, status_e expect_status, bit exact);
    position_t positions[$];
    longint start;
    int sent = 0;
    int stop_bag = bags;
    int stop_pos = 0;
    int applied = 0;
    bit expect_zeroed = 1'b0;
    bit oob_placed = 1'b0;
    bit err_placed = 1'b0;
    int oob_index = -1;
    int err_index = -1;

    // Start the job with no failing read seen
    read_failed = 1'b0;

    // Build the batch
    for (int b = 0; b < bags; b++) begin
      int len;
      len = $urandom_range((b == 7) ? 1 : 0, max_len);
      if (len == 0) begin
        position_t empty;
        empty.entry = '0;
        empty.entry.kind = BwdEmpty;
        empty.entry.bag = b;
        empty.entry.bag_last = 1'b1;
        empty.update = 1'b0;
        positions.push_back(empty);
      end
      for (int p = 0; p < len; p++) begin
        position_t position;
        longint index;
        index = ($urandom_range(0, 99) < hot) ? 3 : $urandom_range(0, Rows - 1);
        position.entry = '0;
        position.entry.kind = BwdIndex;
        position.entry.bag = b;
        position.entry.pos = p;
        position.entry.bag_last = (p == len - 1);
        position.entry.count = len;
        position.entry.index = index;
        position.entry.weight = f_value($urandom_range(1, 16));
        position.update = 1'b1;
        if ($urandom_range(0, 19) == 0) begin
          position.entry.index = 64'hFFFF_FFFF_0000_0001;
          position.update = 1'b0;
        end else if ($urandom_range(0, 19) == 0 && !job_table[0].desc.bounds_abort) begin
          position.entry.index = Rows + 5;
          position.update = 1'b0;
        end
        if (forced_rows.exists(positions.size())) begin
          position.entry.index = forced_rows[positions.size()];
          position.update = 1'b1;
        end
        if (b == 7 && p == 0) begin
          position.entry.index = 5;
          position.update = 1'b1;
        end
        if (oob_at >= 0 && positions.size() >= oob_at && !oob_placed) begin
          oob_placed = 1'b1;
          oob_index = positions.size();
          position.entry.index = Rows;
          position.update = 1'b0;
        end
        if (err_at >= 0 && positions.size() >= err_at && !err_placed) begin
          err_placed = 1'b1;
          err_index = positions.size();
          position.entry.err = 1'b1;
          position.update = 1'b0;
        end
        if (!position.entry.err && position.entry.index >= Rows &&
            position.entry.index != job_table[0].desc.pad_index) begin
          expect_zeroed = !job_table[0].desc.bounds_abort;
        end
        positions.push_back(position);
      end
    end

    // Send it, with an abort when the given position is sent
    @(negedge clk);
    start = cycle;
    foreach (positions[k]) begin
      if (abort_at >= 0 && k == abort_at) begin
        abort[0] = 1'b1;
      end
      bwd = positions[k].entry;
      bwd_valid = 1'b1;
      while (!bwd_ready) @(negedge clk);
      @(negedge clk);
      abort[0] = 1'b0;
      sent++;
    end
    sent_cycles = cycle - start;
    bwd = '0;
    bwd.kind = BwdEnd;
    bwd.bag = bags;
    bwd.status = StatusOk;
    bwd_valid = 1'b1;
    while (!bwd_ready) @(negedge clk);
    @(negedge clk);
    bwd_valid = 1'b0;

    while (!done_valid) begin
      @(negedge clk);
      // Stop at a hang, since the jobs after it would start from a stuck unit
      if (cycle - start > Watchdog) begin
        $fatal(1, "%s: job did not complete", name);
      end
    end

    // Check the record, and that nothing is left in flight
    if (reads.size() != 0 || cmds.size() != 0 || resps.size() != 0) begin
      $error("%s: done with %0d reads, %0d writes and %0d responses outstanding", name,
             reads.size(), cmds.size(), resps.size());
      errors++;
    end
    if (done.status != expect_status) begin
      $error("%s: status %0h, expected %0h", name, done.status, expect_status);
      errors++;
    end
    if (expect_status == StatusOk) begin
      if (done.bags != bags || done.error_bag != 0 || done.error_pos != 0) begin
        $error("%s: bags %0d error bag %0d pos %0d, expected %0d, 0, 0", name, done.bags,
               done.error_bag, done.error_pos, bags);
        errors++;
      end
    end else begin
      stop_bag = done.error_bag;
      stop_pos = done.error_pos;
      if (done.bags != done.error_bag) begin
        $error("%s: bags %0d with error bag %0d", name, done.bags, done.error_bag);
        errors++;
      end
    end
    if (exact && (oob_at >= 0 || err_at >= 0)) begin
      int at;
      at = (oob_at >= 0) ? oob_index : err_index;
      if (done.error_bag != positions[at].entry.bag || done.error_pos != positions[at].entry.pos) begin
        $error("%s: stop at bag %0d pos %0d, expected bag %0d pos %0d", name, done.error_bag,
               done.error_pos, positions[at].entry.bag, positions[at].entry.pos);
        errors++;
      end
    end
    if (done.zeroed != (expect_zeroed && (expect_status == StatusOk))) begin
      if (expect_status == StatusOk) begin
        $error("%s: zeroed %0d, expected %0d", name, done.zeroed, expect_zeroed);
        errors++;
      end
    end

    // Apply the reference updates before the stop, or take the memory as is
    foreach (positions[k]) begin
      bwd_t e;
      e = positions[k].entry;
      if (positions[k].update && ({e.bag, e.pos} < {32'(stop_bag), 32'(stop_pos)})) begin
        apply_update(int'(e.bag), longint'(e.index), e.weight, int'(e.count));
        applied++;
      end
    end
    @(negedge clk);
    $display("[%s] %0d positions, %0d updates applied, status %0h at bag %0d pos %0d, %0d cycles",
             name, sent, applied, done.status, done.error_bag, done.error_pos, cycle - start);
    if (exact) check_images(name);
    ref_mem = mem;
    last_positions = positions;
  endtask

  // The stop must be the first update in batch order of a row in the given range
  task automatic check_first_index(longint first_row, longint last_row);
    foreach (last_positions[k]) begin
      if (last_positions[k].update && last_positions[k].entry.index >= first_row &&
          last_positions[k].entry.index <= last_row) begin
        if (done.error_bag != last_positions[k].entry.bag ||
            done.error_pos != last_positions[k].entry.pos) begin
          $error(
              "stop at bag %0d pos %0d, the first update of rows %0d to %0d is at bag %0d pos %0d",
              done.error_bag, done.error_pos, first_row, last_row, last_positions[k].entry.bag,
              last_positions[k].entry.pos);
          errors++;
        end
        return;
      end
    end
    $error("rows %0d to %0d are not in the batch", first_row, last_row);
    errors++;
  endtask

  // The stop must be the first update of a bag whose gradient row touches the failing beat
  task automatic check_first_gradient(longint fault);
    longint beat_first;
    beat_first = fault & ~longint'(63);
    foreach (last_positions[k]) begin
      longint row_first;
      row_first = longint'(GradBase) + longint'(last_positions[k].entry.bag) * GradStride;
      if (last_positions[k].update && row_first <= beat_first + 63 &&
          row_first + 4 * Dim - 1 >= beat_first) begin
        if (done.error_bag != last_positions[k].entry.bag ||
            done.error_pos != last_positions[k].entry.pos) begin
          $error("stop at bag %0d pos %0d, expected bag %0d pos %0d", done.error_bag,
                 done.error_pos, last_positions[k].entry.bag, last_positions[k].entry.pos);
          errors++;
        end
        return;
      end
    end
    $error("no update reads the failing gradient beat");
    errors++;
  endtask


  // Compare the table and state images
  task automatic check_images(string name);
    int mismatches = 0;
    foreach (ref_mem[a]) begin
      if (!mem.exists(a) || mem[a] !== ref_mem[a]) begin
        if (mismatches < 8) begin
          $error("%s: byte at %0h is %0h, expected %0h", name, a, mem.exists(a) ? mem[a] : 8'hxx,
                 ref_mem[a]);
        end
        mismatches++;
      end
    end
    errors += mismatches;
    if (mismatches != 0) $error("%s: %0d of %0d bytes differ", name, mismatches, ref_mem.size());
  endtask

  initial begin
    job_table = '0;
    job_table[0].desc.table_base = TableBase;
    job_table[0].desc.row_stride = RowStride;
    job_table[0].desc.row_count = Rows;
    job_table[0].desc.dim = Dim;
    job_table[0].desc.op = OpBackward;
    job_table[0].desc.pool = Pool;
    job_table[0].desc.log2_chunk = 4;
    job_table[0].desc.adagrad = Adagrad;
    job_table[0].desc.table_bf16 = Bf16;
    job_table[0].desc.grad_base = GradBase;
    job_table[0].desc.grad_stride = GradStride;
    job_table[0].desc.lr = 32'h3E80_0000;
    job_table[0].desc.eps = 32'h3C23_D70A;
    job_table[0].desc.state_base = StateBase;

    // Fill rows, state words and gradients
    for (int r = 0; r < Rows; r++) begin
      for (int j = 0; j < Dim; j++) begin
        if (Bf16) begin
          write16(0, longint'(TableBase) + r * RowStride + 2 * j, to_bf16(
                  f_value($urandom_range(0, 64)) + $urandom_range(0, 255)));
        end else begin
          write32(0, longint'(TableBase) + r * RowStride + 4 * j, f_value($urandom_range(0, 64)));
        end
      end
      write32(0, longint'(StateBase) + 4 * r, f_value($urandom_range(1, 8)));
    end
    for (int b = 0; b < 64; b++) begin
      for (int j = 0; j < Dim; j++) begin
        write32(0, longint'(GradBase) + b * GradStride + 4 * j, f_value($urandom_range(0, 16)));
      end
    end
    ref_mem = mem;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Throughput: long bags of distinct rows and no stalls at the ports
    if (Perf) begin
      run_job("throughput", 16, 128, 0, -1, -1, -1, StatusOk, 1'b1);
      $display("[throughput] positions sent in %0d cycles, peak of %0d updates in flight",
               sent_cycles, in_flight_peak);
      if (in_flight_peak < 64) begin
        $error("only %0d updates in flight", in_flight_peak);
        errors++;
      end
      if (errors == 0) $display("PASS: update unit");
      else $error("FAIL: update unit, %0d errors", errors);
      $finish;
    end

    // Clean jobs, padding and the zero policy
    job_table[0].desc.pad_en = 1'b1;
    job_table[0].desc.pad_index = 64'hFFFF_FFFF_0000_0001;
    job_table[0].desc.index64 = 1'b1;
    run_job("clean", 12, 6, 30, -1, -1, -1, StatusOk, 1'b1);
    run_job("clean_long", 40, 12, 10, -1, -1, -1, StatusOk, 1'b1);
    run_job("hot_row", 6, 40, 80, -1, -1, -1, StatusOk, 1'b1);
    run_job("same_row", 6, 30, 100, -1, -1, -1, StatusOk, 1'b1);
    run_job("same_row_long", 6, 100, 100, -1, -1, -1, StatusOk, 1'b1);

    // Stops found in batch order: every update before the stop and none after
    job_table[0].desc.bounds_abort = 1'b1;
    run_job("bounds_abort", 30, 8, 20, 57, -1, -1, StatusOutOfRange, 1'b1);
    job_table[0].desc.bounds_abort = 1'b0;
    run_job("index_error", 30, 8, 20, -1, 41, -1, StatusReadError, 1'b1);
    run_job("abort", 30, 8, 20, -1, -1, 70, StatusAborted, 1'b1);

    // Read and write errors: the record names the earliest failing position
    faults.push_back('{first: longint'(TableBase) + 11 * RowStride,
                     last: longint'(TableBase) + 11 * RowStride, write: 1'b0});
    run_job("row_read_error", 30, 8, 0, -1, -1, -1, StatusReadError, 1'b0);
    check_first_index(11, 11);
    faults.delete();

    // Fail a read beat in the middle of a row, whose write may already have started
    begin
      longint       fault;
      int           row_bytes;
      int           poisoned_before;
      logic   [7:0] prior           [longint];
      row_bytes = Bf16 ? 2 * Dim : 4 * Dim;
      fault = longint'(TableBase) + 21 * RowStride + row_bytes / 2;
      faults.push_back('{first: fault, last: fault, write: 1'b0});
      poisoned_before = poisoned_beats;
      prior = mem;
      run_job("row_late_read_error", 30, 8, 0, -1, -1, -1, StatusReadError, 1'b0);
      check_first_index(21, 21);
      for (longint a = fault & ~longint'(63); a <= (fault | 63); a++) begin
        if (mem.exists(a) != prior.exists(a) || (mem.exists(a) && mem[a] !== prior[a])) begin
          $error("row_late_read_error: byte at %h of the failed beat was written", a);
          errors++;
        end
      end
      $display("[row_late_read_error] %0d poisoned W beats", poisoned_beats - poisoned_before);
      if (row_bytes > 256 && poisoned_beats == poisoned_before) begin
        $error("row_late_read_error: no W beat poisoned");
        errors++;
      end
      faults.delete();
    end

    faults.push_back('{first: longint'(TableBase) + 13 * RowStride,
                     last: longint'(TableBase) + 13 * RowStride, write: 1'b1});
    run_job("row_write_error", 30, 8, 0, -1, -1, -1, StatusWriteError, 1'b0);
    check_first_index(13, 13);
    faults.delete();
    faults.push_back('{first: longint'(GradBase) + 7 * GradStride,
                     last: longint'(GradBase) + 7 * GradStride, write: 1'b0});
    run_job("grad_read_error", 30, 8, 0, -1, -1, -1, StatusReadError, 1'b0);
    check_first_gradient(longint'(GradBase) + 7 * GradStride);
    faults.delete();
    if (Adagrad) begin
      faults.push_back('{first: longint'(StateBase) + 4 * 17, last: longint'(StateBase) + 4 * 17,
                       write: 1'b0});
      run_job("state_read_error", 30, 8, 0, -1, -1, -1, StatusReadError, 1'b0);
      check_first_index(16, 31);
      faults.delete();
      faults.push_back('{first: longint'(StateBase) + 4 * 19, last: longint'(StateBase) + 4 * 19,
                       write: 1'b1});
      run_job("state_write_error", 30, 8, 0, -1, -1, -1, StatusWriteError, 1'b0);
      check_first_index(19, 19);
      faults.delete();
    end

    // A clean job after the errors
    run_job("clean_after", 20, 8, 10, -1, -1, -1, StatusOk, 1'b1);

    if (errors == 0) $display("PASS: update unit");
    else $error("FAIL: update unit, %0d errors", errors);
    $finish;
  end

endmodule
