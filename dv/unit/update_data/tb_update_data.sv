// Gradient buffer and row path testbench

module tb_update_data;

  import cur_pkg::*;
  import cur_update_pkg::*;

  localparam cfg_t Cfg = '{
      ports: 4,
      reducers: 8,
      lanes: 16,
      reads: 256,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 32768,
      window: 256,
      jobs: 8,
      idx_blocks: 256,
      idx_unslotted: 32,
      cache_lines: 0,
      training: 1'b1
  };

  localparam int unsigned Jobs = Cfg.jobs;
  localparam int unsigned MemLines = 1 << 14;
  localparam int unsigned ExpLines = 1 << 14;
  localparam int unsigned SumCredits = 8;
  localparam longint unsigned WatchdogCycles = 400_000;
  localparam int unsigned ReportErrors = 20;

  class load_c;
    int               job;
    logic [ BagW-1:0] bag;
    logic [AddrW-1:0] addr;
    int               count;
    int               err_beat;
    logic [  FpW-1:0] scale;
    bit               err;
    int               dim;
    int               slot;
    int               rows;
    int               rows_done;
    int               sum_busy;
    bit               offered;
    bit               freed;
  endclass

  class row_c;
    int               load;
    int               entry;
    logic [AddrW-1:0] addr;
    bit               bf16;
    logic [  FpW-1:0] scale;
    logic [  FpW-1:0] rate;
    int               err_beat;
    bit               err;
    int               exp_line;
    int               bytes;
  endclass

  class read_c;
    int                 owner;
    logic   [AddrW-1:0] addr;
    int                 beats;
    bit                 row_first;
    bit                 row_last;
    logic   [      5:0] offset;
    int                 first_beat;
    longint             release_at;
  endclass

  logic                    clk;
  logic                    rst_n;
  job_t    [     Jobs-1:0] job_table;
  logic                    load_valid;
  logic                    load_ready;
  gload_t                  load;
  logic                    ready_valid;
  logic                    ready_ready;
  gready_t                 ready;
  logic                    free_valid;
  logic    [GradSlotW-1:0] free_slot;
  logic                    rd_valid;
  logic                    rd_ready;
  rd_t                     rd;
  logic                    gbeat_valid;
  logic                    gbeat_ready;
  beat_t                   gbeat;
  logic    [ RowDataW-1:0] gbeat_data;
  logic                    line_valid;
  logic                    line_ready;
  gline_t                  line;
  logic                    gline_valid;
  logic    [LineDataW-1:0] gline_data;
  logic                    sum_valid;
  logic                    sum_ready;
  gline_t                  sum_line;
  logic                    sum_gline_valid;
  logic    [LineDataW-1:0] sum_gline_data;
  logic                    ctx_valid;
  logic                    ctx_ready;
  rctx_t                   ctx;
  logic                    rbeat_valid;
  logic                    rbeat_ready;
  beat_t                   rbeat;
  logic    [ RowDataW-1:0] rbeat_data;
  logic                    wcmd_valid;
  logic                    wcmd_ready;
  wcmd_t                   wcmd;
  logic                    wdata_valid;
  logic                    wdata_ready;
  wdata_t                  wdata;
  logic                    done_valid;
  rdone_t                  done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  cur_update_grad #(
      .Cfg(Cfg)
  ) u_grad (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .job_table_i      (job_table),
      .load_valid_i     (load_valid),
      .load_ready_o     (load_ready),
      .load_i           (load),
      .ready_valid_o    (ready_valid),
      .ready_ready_i    (ready_ready),
      .ready_o          (ready),
      .free_valid_i     (free_valid),
      .free_slot_i      (free_slot),
      .rd_valid_o       (rd_valid),
      .rd_ready_i       (rd_ready),
      .rd_o             (rd),
      .beat_valid_i     (gbeat_valid),
      .beat_ready_o     (gbeat_ready),
      .beat_i           (gbeat),
      .beat_data_i      (gbeat_data),
      .row_line_valid_i (line_valid),
      .row_line_ready_o (line_ready),
      .row_line_i       (line),
      .row_gline_valid_o(gline_valid),
      .row_gline_data_o (gline_data),
      .sum_line_valid_i (sum_valid),
      .sum_line_ready_o (sum_ready),
      .sum_line_i       (sum_line),
      .sum_gline_valid_o(sum_gline_valid),
      .sum_gline_data_o (sum_gline_data)
  );

  cur_update_row #(
      .Cfg(Cfg)
  ) u_row (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ctx_valid_i  (ctx_valid),
      .ctx_ready_o  (ctx_ready),
      .ctx_i        (ctx),
      .beat_valid_i (rbeat_valid),
      .beat_ready_o (rbeat_ready),
      .beat_i       (rbeat),
      .beat_data_i  (rbeat_data),
      .line_valid_o (line_valid),
      .line_ready_i (line_ready),
      .line_o       (line),
      .gline_valid_i(gline_valid),
      .gline_data_i (gline_data),
      .wcmd_valid_o (wcmd_valid),
      .wcmd_ready_i (wcmd_ready),
      .wcmd_o       (wcmd),
      .wdata_valid_o(wdata_valid),
      .wdata_ready_i(wdata_ready),
      .wdata_o      (wdata),
      .done_valid_o (done_valid),
      .done_o       (done)
  );

  // Scenario from the generator
  logic   [RowDataW-1:0] mem               [ MemLines];
  logic   [RowDataW-1:0] expected          [ ExpLines];
  logic   [   AddrW-1:0] mem_base;
  int                    dims              [     Jobs];
  int                    pools             [     Jobs];
  load_c                 loads             [        $];
  row_c                  rows              [        $];
  int                    errors;
  longint                cycle;
  int                    gap;
  int                    stall;
  int                    latency;
  int                    min_rate;
  bit                    sum_reads;

  // Agent state
  int                    loads_sent;
  longint                load_waits;
  int                    slots_peak;
  read_c                 grad_reads        [        $];
  int                    grad_read_load;
  int                    grad_read_piece;
  read_c                 grad_beat_read;
  int                    grad_beat_index;
  int                    loads_offered;
  int                    rows_pushed;
  read_c                 row_reads         [        $];
  read_c                 row_beat_read;
  int                    row_beat_index;
  longint                row_beats_taken;
  longint                first_row_beat;
  longint                last_row_beat;
  int                    sum_expect_load   [        $];
  int                    sum_expect_line   [        $];
  int                    sum_outstanding;
  int                    sum_checked;
  int                    sum_pick;
  int                    sum_next_line;
  int                    cmds_taken;
  int                    rows_written;
  int                    write_beat;
  longint                wdata_taken;
  longint                first_wdata;
  longint                last_wdata;
  int                    rows_done;
  int                    freeable          [        $];
  int                    loads_freed;
  int                    slot_owner        [GradSlots];
  int                    row_expect_load   [        $];
  int                    row_expect_line   [        $];
  int                    row_lines_checked;

  task automatic fail(string message);
    errors++;
    if (errors <= ReportErrors) $error("%s", message);
  endtask

  function automatic logic [7:0] mem_byte(logic [AddrW-1:0] addr);
    logic [AddrW-1:0] offset;
    offset = addr - mem_base;
    return mem[offset[AddrW-1:6]][offset[5:0]*8+:8];
  endfunction

  function automatic logic [31:0] mem_word(logic [AddrW-1:0] addr);
    return {mem_byte(addr + 3), mem_byte(addr + 2), mem_byte(addr + 1), mem_byte(addr)};
  endfunction

  // Compare one G line with memory, element by element within the load's dimension
  task automatic check_gline(string port, load_c l, int line_index, logic [LineDataW-1:0] data);
    for (int lane = 0; lane < UpdLanes; lane++) begin
      int element;
      element = 16 * line_index + lane;
      if (element < l.dim && data[lane*32+:32] != mem_word(l.addr + AddrW'(4 * element))) begin
        fail($sformatf(
             "%s line %0d of slot %0d lane %0d: got %h, want %h",
             port,
             line_index,
             l.slot,
             lane,
             data[lane*32+:32],
             mem_word(
                 l.addr + AddrW'(4 * element)
             )
             ));
      end
    end
  endtask

  function automatic logic [RowDataW-1:0] mem_line(logic [AddrW-1:0] addr);
    logic [AddrW-1:0] offset;
    offset = addr - mem_base;
    return mem[offset[AddrW-1:6]];
  endfunction

  // Reads of a row: one per 4 KB page it touches
  function automatic void add_reads(ref read_c queue[$], input int owner,
                                    input logic [AddrW-1:0] addr, input int bytes,
                                    input longint release_at);
    logic [AddrW-1:0] last;
    read_c first;
    read_c second;
    last = addr + AddrW'(bytes) - 1;
    first = new();
    first.owner = owner;
    first.addr = {addr[AddrW-1:6], 6'd0};
    first.offset = addr[5:0];
    first.row_first = 1'b1;
    first.first_beat = 0;
    first.release_at = release_at;
    if (addr[AddrW-1:12] == last[AddrW-1:12]) begin
      first.beats = int'(last[11:6]) - int'(addr[11:6]) + 1;
      first.row_last = 1'b1;
      queue.push_back(first);
    end else begin
      first.beats = 64 - int'(addr[11:6]);
      first.row_last = 1'b0;
      queue.push_back(first);
      second = new();
      second.owner = owner;
      second.addr = {last[AddrW-1:12], 12'd0};
      second.offset = '0;
      second.row_first = 1'b0;
      second.row_last = 1'b1;
      second.beats = int'(last[11:6]) + 1;
      second.first_beat = first.beats;
      second.release_at = release_at;
      queue.push_back(second);
    end
  endfunction

  // Read the scenario
  initial begin
    string dir;
    int fd;
    int jobs;
    int load_count;
    int row_count;
    int exp_lines;
    int fields;

    errors = 0;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    if (!$value$plusargs("gap=%d", gap)) gap = 30;
    if (!$value$plusargs("stall=%d", stall)) stall = 30;
    if (!$value$plusargs("latency=%d", latency)) latency = 60;
    if (!$value$plusargs("min_rate=%d", min_rate)) min_rate = 0;
    sum_reads = !$test$plusargs("no_sum");
    $readmemh({dir, "/mem.hex"}, mem);
    $readmemh({dir, "/exp.hex"}, expected);
    fd = $fopen({dir, "/scenario.txt"}, "r");
    if (fd == 0) $fatal(1, "no scenario in %s", dir);
    fields = $fscanf(fd, "%h %d %d %d %d\n", mem_base, jobs, load_count, row_count, exp_lines);
    if (fields != 5 || jobs != Jobs || exp_lines > ExpLines) $fatal(1, "bad scenario header");
    for (int job = 0; job < Jobs; job++) begin
      fields = $fscanf(fd, "%d %d\n", dims[job], pools[job]);
    end
    for (int index = 0; index < load_count; index++) begin
      load_c l;
      int err;
      l = new();
      fields = $fscanf(fd, "%d %h %h %d %d %h %d\n", l.job, l.bag, l.addr, l.count, l.err_beat,
                       l.scale, err);
      if (fields != 7) $fatal(1, "bad load line %0d", index);
      l.err  = err[0];
      l.dim  = dims[l.job];
      l.slot = -1;
      loads.push_back(l);
    end
    for (int index = 0; index < row_count; index++) begin
      row_c r;
      int   bf16;
      int   err;
      r = new();
      fields = $fscanf(
          fd,
          "%d %d %h %d %h %h %d %d %d\n",
          r.load,
          r.entry,
          r.addr,
          bf16,
          r.scale,
          r.rate,
          r.err_beat,
          err,
          r.exp_line
      );
      if (fields != 9) $fatal(1, "bad row line %0d", index);
      r.bf16  = bf16[0];
      r.err   = err[0];
      r.bytes = (r.bf16 ? 2 : 4) * loads[r.load].dim;
      loads[r.load].rows++;
      rows.push_back(r);
    end
    $fclose(fd);
    foreach (slot_owner[slot]) slot_owner[slot] = -1;
    $display("scenario: %0d loads, %0d rows, gap %0d%%, stall %0d%%, latency %0d", load_count,
             row_count, gap, stall, latency);
  end

  // Job table
  always_comb begin
    job_table = '0;
    for (int job = 0; job < Jobs; job++) begin
      job_table[job].desc.dim  = DimW'(dims[job]);
      job_table[job].desc.pool = 2'(pools[job]);
      job_table[job].desc.op   = OpBackward;
    end
  end

  // Reset and watchdog
  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d rows done of %0d, %0d loads offered", rows_done, rows.size(),
             loads_offered);
      $display("FAIL");
      $finish;
    end
  end

  initial cycle = 0;

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // Gradient loads, in order
  always @(posedge clk) begin
    int next;
    if (!rst_n) begin
      load_valid <= 1'b0;
      load <= '0;
      loads_sent = 0;
      load_waits = 0;
      slots_peak = 0;
    end else begin
      if (load_valid && load_ready) loads_sent++;
      if (load_valid && !load_ready) load_waits++;
      if (loads_sent - loads_freed > slots_peak) slots_peak = loads_sent - loads_freed;
      if (!load_valid || load_ready) begin
        next = loads_sent;
        if (next < loads.size() && !chance(gap)) begin
          load_valid <= 1'b1;
          load.job   <= JobW'(loads[next].job);
          load.bag   <= loads[next].bag;
          load.addr  <= loads[next].addr;
          load.count <= LenW'(loads[next].count);
        end else begin
          load_valid <= 1'b0;
        end
      end
    end
  end

  // Gradient reads: check them against the load order and return their beats
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ready <= 1'b0;
      gbeat_valid <= 1'b0;
      gbeat <= '0;
      gbeat_data <= '0;
      grad_read_load  = 0;
      grad_read_piece = 0;
      grad_beat_index = 0;
    end else begin
      rd_ready <= !chance(stall);
      if (rd_valid && rd_ready) begin
        read_c expect_reads[$];
        read_c want;
        load_c l;
        if (grad_read_load >= loads_sent) begin
          fail($sformatf("gradient read before its load: %p", rd));
        end else begin
          l = loads[grad_read_load];
          expect_reads.delete();
          add_reads(expect_reads, grad_read_load, l.addr, 4 * l.dim,
                    cycle + longint'($urandom_range(latency / 4, latency)));
          want = expect_reads[grad_read_piece];
          if (rd.kind != RdRow || !rd.upd || rd.slot != UpdRdGrad || rd.addr != want.addr ||
              int'(rd.len) != want.beats - 1 || rd.offset != want.offset ||
              rd.row_first != want.row_first || rd.row_last != want.row_last ||
              rd.job != JobW'(l.job) || rd.bag != l.bag) begin
            fail($sformatf(
                 "read %0d.%0d: addr %h len %0d offset %0d, want %h %0d %0d",
                 grad_read_load,
                 grad_read_piece,
                 rd.addr,
                 rd.len,
                 rd.offset,
                 want.addr,
                 want.beats - 1,
                 want.offset
                 ));
          end
          if (grad_read_piece == 0) l.slot = int'(rd.win);
          else if (int'(rd.win) != l.slot) fail("gradient read pieces name two slots");
          grad_reads.push_back(want);
          if (grad_read_piece + 1 == expect_reads.size()) begin
            grad_read_load++;
            grad_read_piece = 0;
          end else begin
            grad_read_piece++;
          end
        end
      end

      // Return beats in issue order
      if (gbeat_valid && gbeat_ready) grad_beat_index++;
      if (!gbeat_valid || gbeat_ready) begin
        if (grad_beat_read != null && grad_beat_index == grad_beat_read.beats) begin
          grad_beat_read  = null;
          grad_beat_index = 0;
        end
        if (grad_beat_read == null && grad_reads.size() != 0 &&
            grad_reads[0].release_at <= cycle) begin
          grad_beat_read = grad_reads.pop_front();
        end
        if (grad_beat_read != null && !chance(gap)) begin
          load_c l;
          int beat;
          l = loads[grad_beat_read.owner];
          beat = grad_beat_read.first_beat + grad_beat_index;
          gbeat_valid <= 1'b1;
          gbeat <= '0;
          gbeat.kind <= RdRow;
          gbeat.row_first <= grad_beat_read.row_first && grad_beat_index == 0;
          gbeat.row_last <= grad_beat_read.row_last && grad_beat_index == grad_beat_read.beats - 1;
          gbeat.status <= (beat == l.err_beat) ? StatusReadError : StatusOk;
          gbeat.offset <= grad_beat_read.offset;
          gbeat.slot <= UpdRdGrad;
          gbeat.win <= WinW'(l.slot);
          gbeat.job <= JobW'(l.job);
          gbeat.bag <= l.bag;
          gbeat_data <= mem_line(grad_beat_read.addr + AddrW'(64 * grad_beat_index));
        end else begin
          gbeat_valid <= 1'b0;
        end
      end
    end
  end

  // Loaded rows, offered in load order
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_ready <= 1'b0;
      loads_offered = 0;
    end else begin
      ready_ready <= !chance(stall);
      if (ready_valid && ready_ready) begin
        load_c l;
        if (loads_offered >= grad_read_load) begin
          fail("gradient offered before its reads");
        end else begin
          l = loads[loads_offered];
          if (int'(ready.slot) != l.slot || ready.err != l.err || ready.scale != l.scale) begin
            fail($sformatf(
                 "load %0d offered slot %0d err %b scale %h, want slot %0d err %b scale %h (n %0d)",
                 loads_offered,
                 ready.slot,
                 ready.err,
                 ready.scale,
                 l.slot,
                 l.err,
                 l.scale,
                 l.count
                 ));
          end
          l.offered = 1'b1;
          slot_owner[l.slot] = loads_offered;
          loads_offered++;
        end
      end
    end
  end

  // Row contexts, once the row's gradient is loaded, then the row's beats
  always @(posedge clk) begin
    int next;
    if (!rst_n) begin
      ctx_valid <= 1'b0;
      ctx <= '0;
      rows_pushed = 0;
    end else begin
      if (ctx_valid && ctx_ready) begin
        row_c r;
        r = rows[rows_pushed];
        add_reads(row_reads, rows_pushed, r.addr, r.bytes, cycle + longint'($urandom_range(
                  latency / 4, latency)));
        rows_pushed++;
      end
      if (!ctx_valid || ctx_ready) begin
        next = rows_pushed;
        if (next < rows.size() && loads[rows[next].load].offered && !chance(gap)) begin
          row_c r;
          r = rows[next];
          ctx_valid <= 1'b1;
          ctx.entry <= HazW'(r.entry);
          ctx.addr  <= r.addr;
          ctx.bf16  <= r.bf16;
          ctx.dim   <= DimW'(loads[r.load].dim);
          ctx.slot  <= GradSlotW'(loads[r.load].slot);
          ctx.scale <= r.scale;
          ctx.rate  <= r.rate;
        end else begin
          ctx_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rbeat_valid <= 1'b0;
      rbeat <= '0;
      rbeat_data <= '0;
      row_beat_index  = 0;
      row_beats_taken = 0;
      first_row_beat  = -1;
    end else begin
      if (rbeat_valid && rbeat_ready) begin
        row_beat_index++;
        row_beats_taken++;
        if (first_row_beat < 0) first_row_beat = cycle;
        last_row_beat = cycle;
      end
      if (!rbeat_valid || rbeat_ready) begin
        if (row_beat_read != null && row_beat_index == row_beat_read.beats) begin
          row_beat_read  = null;
          row_beat_index = 0;
        end
        if (row_beat_read == null && row_reads.size() != 0 && row_reads[0].release_at <= cycle)
        begin
          row_beat_read = row_reads.pop_front();
        end
        if (row_beat_read != null && !chance(gap)) begin
          row_c r;
          int   beat;
          r = rows[row_beat_read.owner];
          beat = row_beat_read.first_beat + row_beat_index;
          rbeat_valid <= 1'b1;
          rbeat <= '0;
          rbeat.kind <= RdRow;
          rbeat.row_first <= row_beat_read.row_first && row_beat_index == 0;
          rbeat.row_last <= row_beat_read.row_last && row_beat_index == row_beat_read.beats - 1;
          rbeat.status <= (beat == r.err_beat) ? StatusReadError : StatusOk;
          rbeat.offset <= row_beat_read.offset;
          rbeat.slot <= UpdRdRow;
          rbeat.win <= WinW'(r.entry);
          rbeat_data <= mem_line(row_beat_read.addr + AddrW'(64 * row_beat_index));
        end else begin
          rbeat_valid <= 1'b0;
        end
      end
    end
  end

  // Ordered-sum reads of loaded gradients, checked against memory
  always @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
      sum_line  <= '0;
      sum_outstanding = 0;
      sum_checked = 0;
      sum_pick = -1;
    end else begin
      if (sum_gline_valid) begin
        load_c l;
        int line_index;
        if (sum_expect_load.size() == 0) begin
          fail("sum line without a request");
        end else begin
          l = loads[sum_expect_load.pop_front()];
          line_index = sum_expect_line.pop_front();
          check_gline("sum", l, line_index, sum_gline_data);
          l.sum_busy--;
          sum_outstanding--;
          sum_checked++;
        end
      end
      if (sum_valid && sum_ready) begin
        sum_expect_load.push_back(slot_owner[sum_line.slot]);
        sum_expect_line.push_back(int'(sum_line.line));
      end
      // Walk the lines of one loaded slot in order, as the ordered sum does
      if (!sum_valid || sum_ready) begin
        if (sum_pick >= 0 && sum_next_line == (loads[sum_pick].dim + 15) / 16) begin
          loads[sum_pick].sum_busy--;
          sum_pick = -1;
        end
        if (sum_pick < 0 && loads_offered > 0) begin
          sum_pick = $urandom_range(0, loads_offered - 1);
          if (loads[sum_pick].rows_done == loads[sum_pick].rows) sum_pick = -1;
          else loads[sum_pick].sum_busy++;
          sum_next_line = 0;
        end
        if (sum_reads && sum_pick >= 0 && sum_outstanding < SumCredits && !chance(gap)) begin
          sum_valid <= 1'b1;
          sum_line.slot <= GradSlotW'(loads[sum_pick].slot);
          sum_line.line <= RowLineW'(sum_next_line);
          loads[sum_pick].sum_busy++;
          sum_outstanding++;
          sum_next_line++;
        end else begin
          sum_valid <= 1'b0;
        end
      end
    end
  end

  // G lines that the row path reads, checked against memory
  always @(posedge clk) begin
    if (!rst_n) begin
      row_lines_checked = 0;
    end else begin
      if (gline_valid) begin
        load_c l;
        int line_index;
        if (row_expect_load.size() == 0) begin
          fail("row G line without a request");
        end else begin
          l = loads[row_expect_load.pop_front()];
          line_index = row_expect_line.pop_front();
          check_gline("row G", l, line_index, gline_data);
          row_lines_checked++;
        end
      end
      if (line_valid && line_ready) begin
        if (slot_owner[line.slot] < 0) fail($sformatf("row G line of free slot %0d", line.slot));
        row_expect_load.push_back(slot_owner[line.slot]);
        row_expect_line.push_back(int'(line.line));
      end
    end
  end

  // Write port: commands in row order, then every byte of the row checked
  always @(posedge clk) begin
    if (!rst_n) begin
      wcmd_ready  <= 1'b0;
      wdata_ready <= 1'b0;
      cmds_taken   = 0;
      rows_written = 0;
      write_beat   = 0;
      wdata_taken  = 0;
      first_wdata  = -1;
    end else begin
      wcmd_ready  <= !chance(stall);
      wdata_ready <= !chance(stall);
      if (wcmd_valid && wcmd_ready) begin
        row_c r;
        if (cmds_taken >= rows_pushed) begin
          fail("write command before its context");
        end else begin
          r = rows[cmds_taken];
          if (wcmd.addr != r.addr || int'(wcmd.bytes) != r.bytes ||
              wcmd.tag != {WrTagRow, HazW'(r.entry)}) begin
            fail($sformatf(
                 "row %0d command: got addr %h bytes %0d tag %h, want %h %0d %h",
                 cmds_taken,
                 wcmd.addr,
                 wcmd.bytes,
                 wcmd.tag,
                 r.addr,
                 r.bytes,
                 {
                   WrTagRow, HazW'(r.entry)
                 }
                 ));
          end
          cmds_taken++;
        end
      end
      if (wdata_valid && wdata_ready) begin
        row_c r;
        logic [AddrW-1:0] beat_addr;
        int beats;
        int bad;
        logic [7:0] bad_got;
        logic [7:0] bad_want;
        wdata_taken++;
        if (first_wdata < 0) first_wdata = cycle;
        last_wdata = cycle;
        if (rows_written >= cmds_taken) begin
          fail("write data before its command");
        end else begin
          r = rows[rows_written];
          beats = (int'(r.addr[5:0]) + r.bytes + 63) / 64;
          beat_addr = {r.addr[AddrW-1:6], 6'd0} + AddrW'(64 * write_beat);
          bad = -1;
          for (int n = 0; n < 64; n++) begin
            logic [AddrW-1:0] byte_addr;
            longint position;
            byte_addr = beat_addr + AddrW'(n);
            position  = longint'(byte_addr - r.addr);
            if (byte_addr >= r.addr && position < r.bytes) begin
              logic [7:0] want;
              want = expected[r.exp_line+int'(position/64)][(position%64)*8+:8];
              if (wdata.data[n*8+:8] != want && bad < 0) begin
                bad = int'(position);
                bad_got = wdata.data[n*8+:8];
                bad_want = want;
              end
            end
          end
          if (bad >= 0) begin
            fail($sformatf(
                 "row %0d (%s, slot %0d, addr %h) beat %0d: byte %0d of the row is %h, want %h",
                 rows_written,
                 r.bf16 ? "BF16" : "FP32",
                 loads[r.load].slot,
                 r.addr,
                 write_beat,
                 bad,
                 bad_got,
                 bad_want
                 ));
          end
          if (wdata.last != (write_beat == beats - 1)) begin
            fail($sformatf(
                 "row %0d beat %0d of %0d: last %b", rows_written, write_beat, beats, wdata.last));
          end
          if (write_beat == beats - 1) begin
            write_beat = 0;
            rows_written++;
          end else begin
            write_beat++;
          end
        end
      end
    end
  end

  // Row completions, then the row's gradient slot is freed in any order
  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
      free_slot  <= '0;
      rows_done   = 0;
      loads_freed = 0;
    end else begin
      if (done_valid) begin
        row_c r;
        if (rows_done >= rows_written) begin
          fail("row done before its last beat");
        end else begin
          r = rows[rows_done];
          if (int'(done.entry) != r.entry || done.err != r.err) begin
            fail($sformatf(
                 "row %0d done: entry %0d err %b, want %0d %b",
                 rows_done,
                 done.entry,
                 done.err,
                 r.entry,
                 r.err
                 ));
          end
          loads[r.load].rows_done++;
          if (loads[r.load].rows_done == loads[r.load].rows) freeable.push_back(r.load);
          rows_done++;
          if (rows_done % 25 == 0 || rows_done == rows.size()) begin
            $display("[%0d] rows done %0d of %0d, loads freed %0d of %0d", cycle, rows_done,
                     rows.size(), loads_freed, loads.size());
          end
        end
      end
      free_valid <= 1'b0;
      if (freeable.size() != 0 && !chance(gap)) begin
        int pick;
        pick = $urandom_range(0, freeable.size() - 1);
        if (loads[freeable[pick]].sum_busy == 0) begin
          free_valid <= 1'b1;
          free_slot  <= GradSlotW'(loads[freeable[pick]].slot);
          slot_owner[loads[freeable[pick]].slot] = -1;
          loads[freeable[pick]].freed = 1'b1;
          freeable.delete(pick);
          loads_freed++;
        end
      end
    end
  end

  // Finish when every row is done and every slot freed
  always @(posedge clk) begin
    if (rst_n && rows.size() != 0 && rows_done == rows.size() && loads_freed == loads.size() &&
        sum_outstanding == 0) begin
      int rate;
      int write_rate;
      rate = int'((100 * row_beats_taken) / (last_row_beat - first_row_beat + 1));
      write_rate = int'((100 * wdata_taken) / (last_wdata - first_wdata + 1));
      $display("rate: %0d row beats in, %0d%% of cycles; %0d write beats, %0d%% of cycles",
               row_beats_taken, rate, wdata_taken, write_rate);
      $display("G lines checked: %0d on the row port, %0d on the sum port", row_lines_checked,
               sum_checked);
      $display("loads: %0d cycles waiting for room, at most %0d slots held", load_waits,
               slots_peak);
      if (rate < min_rate) fail($sformatf("row beat rate %0d%% below %0d%%", rate, min_rate));
      if (grad_reads.size() != 0 || row_reads.size() != 0) fail("beats left over");
      if (errors == 0) $display("PASS");
      else $display("FAIL: %0d errors", errors);
      $finish;
    end
  end

endmodule
