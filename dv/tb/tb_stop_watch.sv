// Stop checks after a failed access

module tb_stop_watch #(
    parameter type row_req_t = cur_pkg::row_axi_req_t,
    parameter type row_rsp_t = cur_pkg::row_axi_rsp_t,
    parameter type wr_req_t  = cur_pkg::wr_axi_req_t,
    parameter type wr_rsp_t  = cur_pkg::wr_axi_rsp_t
) (
    input logic     clk_i,
    input logic     rst_ni,
    input row_req_t row_req_i,
    input row_rsp_t row_rsp_i,
    input wr_req_t  wr_req_i,
    input wr_rsp_t  wr_rsp_i
);
  import tb_mem_pkg::*;

  localparam int unsigned RowIdW = $bits(row_req_i.ar.id);
  localparam int unsigned WrIdW = $bits(wr_req_i.aw.id);
  localparam int unsigned BusBytes = $bits(wr_req_i.w.strb);
  localparam int unsigned PageBytes = 4096;

  typedef struct {
    addr_t first;
    addr_t last;
  } span_t;

  // Backward job: the failing read, the job's table and state words, and the bytes that the
  // failed read poisons
  typedef struct {
    string       label;
    longint      limit;
    longint      write_limit;
    span_t       fail;
    span_t       table_span;
    span_t       state_span;
    addr_t       base;
    addr_t       stride;
    addr_t       size;
    span_t       poisoned[$];
    longint      fail_at;
    addr_t       fail_line;
    longint      row_write_max;
    longint      state_write_max;
    longint      read_max;
    int unsigned row_writes;
    int unsigned state_writes;
    int unsigned reads;
    int unsigned seconds;
    int unsigned late;
    int unsigned poisoned_writes;
    int unsigned firsts[longint];
    int unsigned seconds_of[longint];
  } bwd_watch_t;

  // Forward job with a failed pooled-row write: the job's rows and the failing bag
  typedef struct {
    string       label;
    longint      limit;
    addr_t       base;
    addr_t       stride;
    addr_t       size;
    longint      bags;
    longint      fail_bag;
    int unsigned bursts;
    int unsigned answered;
    longint      first_b;
    longint      last_b;
    longint      later_aw[$];
  } fwd_watch_t;

  // Row read that fails at a later line of its row: the failing line, the bytes that must never
  // be strobed (that line and every element of the failed row with a byte in it) and the row
  typedef struct {
    string       label;
    span_t       fail;
    span_t       banned;
    span_t       row;
    longint      fail_at;
    int unsigned early_bytes;
    int unsigned late_bytes;
    int unsigned banned_bytes;
  } beat_watch_t;

  bwd_watch_t bwd[$];
  fwd_watch_t fwd[$];
  beat_watch_t beats[$];
  longint     cycle = 0;

  // Reads of row port 0 in flight, and write bursts without their response, by ID
  addr_t       read_addr [logic [RowIdW-1:0]];
  int unsigned read_beat [logic [RowIdW-1:0]];
  addr_t       burst_addr[logic [ WrIdW-1:0]];

  // First violation of each kind fails the run, later ones are counted
  bit          failed_poison = 1'b0;
  bit          failed_write = 1'b0;
  bit          failed_read = 1'b0;
  bit          failed_beat = 1'b0;

  // Write bursts in AW order, for the W beats that follow them, and the W beat log
  addr_t       w_addr[$];
  int unsigned w_beat = 0;
  int          beat_log = 0;

  function automatic bit overlaps(span_t a, span_t b);
    return a.first <= b.last && b.first <= a.last;
  endfunction

  function automatic span_t burst_span(addr_t addr, int unsigned len);
    span_t s;
    s.first = addr;
    s.last  = addr + addr_t'((len + 1) * BusBytes - 1);
    return s;
  endfunction

  function automatic bit crosses_page(addr_t first, addr_t size);
    return first / PageBytes != (first + size - 1) / PageBytes;
  endfunction

  // Read the watches
  initial begin
    string dir;
    string line;
    string kind;
    string label;
    int fd;
    longint n;
    longint limit;
    addr_t a[8];
    dir = ".";
    void'($value$plusargs("imgdir=%s", dir));
    fd = $fopen({dir, "/stop.txt"}, "r");
    if (fd != 0) begin
      while ($fgets(line, fd)) begin
        if ($sscanf(line, "%s", kind) != 1) continue;
        case (kind)
          "B": begin
            bwd_watch_t w;
            if ($sscanf(line, "%s %s %d %d %h %h %h %h %h %h %h %h %h", kind, label, limit,
                        w.write_limit, a[0], a[1], a[2], a[3], a[4], a[5], a[6], a[7], w.size) != 13)
              fail($sformatf("stop watch: bad line '%s'", line));
            w.label = label;
            w.limit = limit;
            w.fail = '{first: a[0], last: a[1]};
            w.table_span = '{first: a[2], last: a[3]};
            w.state_span = '{first: a[4], last: a[5]};
            w.base = a[6];
            w.stride = a[7];
            w.fail_at = -1;
            w.row_write_max = -1;
            w.state_write_max = -1;
            w.read_max = -1;
            w.row_writes = 0;
            w.state_writes = 0;
            w.reads = 0;
            w.seconds = 0;
            w.late = 0;
            w.poisoned_writes = 0;
            if (w.base % BusBytes != 0 || w.stride % BusBytes != 0 || w.size > w.stride)
              fail($sformatf("stop watch %0d: rows must start on lines and not overlap", bwd.size()));
            bwd.push_back(w);
          end
          "P": begin
            void'($sscanf(line, "%s %d %h %h", kind, n, a[0], a[1]));
            bwd[n].poisoned.push_back('{first: a[0], last: a[1]});
          end
          "F": begin
            fwd_watch_t w;
            if ($sscanf(line, "%s %s %d %h %h %h %d %d", kind, label, limit, w.base, w.stride,
                        w.size, w.bags, w.fail_bag) != 8)
              fail($sformatf("stop watch: bad line '%s'", line));
            w.label = label;
            w.limit = limit;
            w.answered = 0;
            w.first_b = -1;
            w.last_b = -1;
            w.bursts = crosses_page(w.base + w.stride * w.fail_bag, w.size) ? 2 : 1;
            if (w.base % BusBytes != 0 || w.stride % BusBytes != 0 || w.size > w.stride)
              fail($sformatf("stop watch: pooled rows of watch %0d must start on lines", fwd.size()));
            fwd.push_back(w);
          end
          "V": begin
            beat_watch_t w;
            if ($sscanf(line, "%s %s %h %h %h %h %h %h", kind, label, a[0], a[1], a[2], a[3], a[4],
                        a[5]) != 8)
              fail($sformatf("stop watch: bad line '%s'", line));
            w.label = label;
            w.fail = '{first: a[0], last: a[1]};
            w.banned = '{first: a[2], last: a[3]};
            w.row = '{first: a[4], last: a[5]};
            w.fail_at = -1;
            w.early_bytes = 0;
            w.late_bytes = 0;
            w.banned_bytes = 0;
            beats.push_back(w);
          end
          default: fail($sformatf("stop watch: unknown line '%s'", kind));
        endcase
      end
      $fclose(fd);
      $display("TB: stop watch: %0d backward and %0d forward jobs", bwd.size(), fwd.size());
    end

    // Open the W beat log
    if (beats.size() != 0) begin
      $display("TB: stop watch: %0d failed beats, W beats logged to %s/wbeats.txt", beats.size(), dir);
      beat_log = $fopen({dir, "/wbeats.txt"}, "w");
      if (beat_log == 0) fail("stop watch: cannot open the W beat log");
      else $fdisplay(beat_log, "# cycle AWADDR beat address WSTRB strobed-bytes");
    end
  end

  // Start the backward watches whose failing lines this error beat holds
  function automatic void error_beat(logic [RowIdW-1:0] id);
    addr_t line;
    span_t beat;
    if (!read_addr.exists(id)) begin
      fail($sformatf("stop watch: error beat of ID %0d without a read", id));
      return;
    end
    line = read_addr[id] + addr_t'(read_beat[id] * BusBytes);
    beat = burst_span(line, 0);
    foreach (bwd[n]) begin
      if (bwd[n].fail_at >= 0 || !overlaps(beat, bwd[n].fail))
        continue;
      bwd[n].fail_at = cycle;
      bwd[n].fail_line = line;
      $display("TB: stop watch %0d (%s): error beat of line %h at cycle %0d", n, bwd[n].label, line,
               cycle);
    end
    foreach (beats[n]) begin
      if (beats[n].fail_at >= 0 || !overlaps(beat, beats[n].fail)) continue;
      beats[n].fail_at = cycle;
      $display("TB: failed beat %0d (%s): error beat of line %h at cycle %0d, %0d bytes of the row strobed before it",
               n, beats[n].label, line, cycle, beats[n].early_bytes);
    end
  endfunction

  // Log one W beat and check its strobed bytes against the failed beats. A W beat never comes
  // before its AW, so the oldest burst without its last beat owns it.
  function automatic void write_beat(logic [BusBytes-1:0] strb, logic last);
    addr_t beat_addr;
    string runs;
    if (w_addr.size() == 0) begin
      fail($sformatf("stop watch: W beat at cycle %0d without an AW", cycle));
      return;
    end
    beat_addr = w_addr[0] + addr_t'(w_beat * BusBytes);

    // Look at strobed bytes only while a failed beat is watched, which is also when the log is open
    if (beats.size() != 0) begin
      runs = "";
      for (int unsigned b = 0; b < BusBytes; b++) begin
        addr_t addr;
        if (!strb[b]) continue;
        addr = beat_addr + addr_t'(b);
        if (b == 0 || !strb[b-1]) runs = {runs, $sformatf(" %h", addr)};
        if (b == BusBytes - 1 || !strb[b+1]) runs = {runs, $sformatf("-%h", addr)};
        foreach (beats[n]) begin
          if (addr >= beats[n].row.first && addr <= beats[n].row.last) begin
            if (beats[n].fail_at < 0) beats[n].early_bytes++;
            else beats[n].late_bytes++;
          end
          if (addr < beats[n].banned.first || addr > beats[n].banned.last) continue;
          beats[n].banned_bytes++;
          if (!failed_beat)
            fail($sformatf(
                 "failed beat %0d (%s): W beat %0d of the burst at %h strobes byte %h at cycle %0d, computed from line %h whose read failed at cycle %0d",
                 n, beats[n].label, w_beat, w_addr[0], addr, cycle, beats[n].fail.first,
                 beats[n].fail_at));
          failed_beat = 1'b1;
        end
      end
      if (beat_log != 0)
        $fdisplay(beat_log, "%0d %h %0d %h %h%s", cycle, w_addr[0], w_beat, beat_addr, strb, runs);
    end
    w_beat++;
    if (last) begin
      void'(w_addr.pop_front());
      w_beat = 0;
    end
  endfunction

  // A row or state read of a stopped job
  function automatic void check_read(addr_t addr, int unsigned len);
    span_t read;
    read = burst_span(addr, len);
    foreach (bwd[n]) begin
      longint gap;
      if (bwd[n].fail_at < 0) continue;
      if (!overlaps(read, bwd[n].table_span) && !overlaps(read, bwd[n].state_span)) continue;
      gap = cycle - bwd[n].fail_at;
      bwd[n].reads++;
      if (gap > bwd[n].read_max) bwd[n].read_max = gap;
      if (gap <= bwd[n].limit) continue;
      bwd[n].late++;
      $display("TB: stop watch %0d: read at %h, %0d cycles after the error beat", n, addr, gap);
      if (!failed_read)
        fail($sformatf(
             "stop watch %0d: row port 0 read at %h at cycle %0d, %0d cycles after the error beat at cycle %0d, limit %0d",
             n, addr, cycle, gap, bwd[n].fail_at, bwd[n].limit));
      failed_read = 1'b1;
    end
  endfunction

  // A row or state write of a backward job, and a pooled-row write of a forward job
  function automatic void check_write(addr_t addr, int unsigned len);
    span_t burst;
    burst = burst_span(addr, len);
    foreach (bwd[n]) begin
      bit in_table;
      bit second;
      longint gap;
      longint row;
      in_table = overlaps(burst, bwd[n].table_span);
      if (!in_table && !overlaps(burst, bwd[n].state_span)) continue;

      // Pair the two bursts of each row that crosses a page
      second = 1'b0;
      if (in_table) begin
        addr_t start;
        row = (addr - bwd[n].base) / bwd[n].stride;
        start = bwd[n].base + addr_t'(row) * bwd[n].stride;
        if (crosses_page(start, bwd[n].size)) begin
          if (addr == (start & ~addr_t'(BusBytes - 1))) begin
            if (!bwd[n].firsts.exists(row)) bwd[n].firsts[row] = 0;
            bwd[n].firsts[row]++;
          end else if (addr == (start + bwd[n].size - 1) / PageBytes * PageBytes) begin
            if (!bwd[n].seconds_of.exists(row)) bwd[n].seconds_of[row] = 0;
            second = bwd[n].firsts.exists(row) && bwd[n].firsts[row] > bwd[n].seconds_of[row];
            bwd[n].seconds_of[row]++;
          end
        end
      end
      if (bwd[n].fail_at < 0 || cycle <= bwd[n].fail_at) continue;
      gap = cycle - bwd[n].fail_at;

      // The bytes of the failed read are never written after it
      foreach (bwd[n].poisoned[k]) begin
        if (!overlaps(burst, bwd[n].poisoned[k])) continue;
        bwd[n].poisoned_writes++;
        $display("TB: stop watch %0d: write at %h of failed bytes %h, %0d cycles after the error beat",
                 n, addr, bwd[n].poisoned[k].first, gap);
        if (!failed_poison)
          fail($sformatf(
               "stop watch %0d: write burst at %h at cycle %0d overlaps %h to %h, whose read failed at cycle %0d",
               n, addr, cycle, bwd[n].poisoned[k].first, bwd[n].poisoned[k].last, bwd[n].fail_at));
        failed_poison = 1'b1;
        break;
      end
      if (second) begin
        bwd[n].seconds++;
        continue;
      end
      if (in_table) begin
        bwd[n].row_writes++;
        if (gap > bwd[n].row_write_max) bwd[n].row_write_max = gap;
      end else begin
        bwd[n].state_writes++;
        if (gap > bwd[n].state_write_max) bwd[n].state_write_max = gap;
      end
      if (gap <= bwd[n].write_limit) continue;
      bwd[n].late++;
      $display("TB: stop watch %0d: %s write at %h, %0d cycles after the error beat", n,
               in_table ? "row" : "state", addr, gap);
      if (!failed_write)
        fail($sformatf(
             "stop watch %0d: %s write burst at %h at cycle %0d, %0d cycles after the error beat at cycle %0d, limit %0d",
             n, in_table ? "row" : "state", addr, cycle, gap, bwd[n].fail_at, bwd[n].write_limit));
      failed_write = 1'b1;
    end
    foreach (fwd[n]) begin
      longint bag;
      if (addr < fwd[n].base || addr > fwd[n].base + fwd[n].stride * fwd[n].bags - 1) continue;
      bag = (addr - fwd[n].base) / fwd[n].stride;
      if (bag > fwd[n].fail_bag) fwd[n].later_aw.push_back(cycle);
    end
  endfunction

  // A write response of a forward watch's failing row
  function automatic void check_response(addr_t addr);
    foreach (fwd[n]) begin
      if (addr < fwd[n].base || addr > fwd[n].base + fwd[n].stride * fwd[n].bags - 1) continue;
      if ((addr - fwd[n].base) / fwd[n].stride != fwd[n].fail_bag) continue;
      fwd[n].answered++;
      if (fwd[n].first_b < 0) fwd[n].first_b = cycle;
      fwd[n].last_b = cycle;
    end
  endfunction

  // Take responses before requests, since an ID may be reused in the cycle that frees it
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (!rst_ni) begin
      read_addr.delete();
      read_beat.delete();
      burst_addr.delete();
      w_addr.delete();
      w_beat = 0;
    end else begin
      if (row_rsp_i.r_valid && row_req_i.r_ready) begin
        if (row_rsp_i.r.resp != 2'b00) error_beat(row_rsp_i.r.id);
        if (read_beat.exists(row_rsp_i.r.id)) read_beat[row_rsp_i.r.id]++;
        if (row_rsp_i.r.last) begin
          read_addr.delete(row_rsp_i.r.id);
          read_beat.delete(row_rsp_i.r.id);
        end
      end
      if (row_req_i.ar_valid && row_rsp_i.ar_ready) begin
        read_addr[row_req_i.ar.id] = row_req_i.ar.addr;
        read_beat[row_req_i.ar.id] = 0;
        check_read(row_req_i.ar.addr, row_req_i.ar.len);
      end
      if (wr_rsp_i.b_valid && wr_req_i.b_ready && burst_addr.exists(wr_rsp_i.b.id)) begin
        check_response(burst_addr[wr_rsp_i.b.id]);
        burst_addr.delete(wr_rsp_i.b.id);
      end
      if (wr_req_i.aw_valid && wr_rsp_i.aw_ready) begin
        burst_addr[wr_req_i.aw.id] = wr_req_i.aw.addr;
        check_write(wr_req_i.aw.addr, wr_req_i.aw.len);
        w_addr.push_back(wr_req_i.aw.addr);
      end
      if (wr_req_i.w_valid && wr_rsp_i.w_ready) write_beat(wr_req_i.w.strb, wr_req_i.w.last);
    end
  end

  // Report each watch, and fail a watch whose failure never came
  final begin
    longint most[string];
    int unsigned beat_early[string];
    int unsigned beat_banned[string];
    foreach (bwd[n]) begin
      string key;
      if (bwd[n].fail_at < 0) begin
        fail($sformatf("stop watch %0d (%s): no error beat of %h to %h on row port 0", n,
                       bwd[n].label, bwd[n].fail.first, bwd[n].fail.last));
        continue;
      end
      $display(
          "TB: stop watch %0d (%s): rows of %0d bytes, after the error beat of line %h at cycle %0d, %0d row writes (latest %0d), %0d state writes (latest %0d), %0d second bursts, %0d reads (latest %0d), %0d past %0d cycles, %0d of failed bytes",
          n, bwd[n].label, bwd[n].size, bwd[n].fail_line, bwd[n].fail_at, bwd[n].row_writes, bwd[n].row_write_max,
          bwd[n].state_writes, bwd[n].state_write_max, bwd[n].seconds, bwd[n].reads,
          bwd[n].read_max, bwd[n].late, bwd[n].limit, bwd[n].poisoned_writes);
      key = {bwd[n].label, "_row_write_max"};
      if (!most.exists(key) || bwd[n].row_write_max > most[key]) most[key] = bwd[n].row_write_max;
      key = {bwd[n].label, "_state_write_max"};
      if (!most.exists(key) || bwd[n].state_write_max > most[key]) most[key] = bwd[n].state_write_max;
      key = {bwd[n].label, "_read_max"};
      if (!most.exists(key) || bwd[n].read_max > most[key]) most[key] = bwd[n].read_max;
    end
    foreach (fwd[n]) begin
      longint latest;
      int unsigned after;
      string key;
      if (fwd[n].answered < fwd[n].bursts) begin
        fail($sformatf("stop watch %0d (%s): %0d of the %0d responses of bag %0d seen", n,
                       fwd[n].label, fwd[n].answered, fwd[n].bursts, fwd[n].fail_bag));
        continue;
      end
      latest = -1;
      after = 0;
      foreach (fwd[n].later_aw[k]) begin
        longint gap;
        gap = fwd[n].later_aw[k] - fwd[n].last_b;
        if (gap > 0) after++;
        if (k == 0 || gap > latest) latest = gap;
      end
      $display(
          "TB: stop watch %0d (%s): bag %0d of %0d failed, responses at cycles %0d and %0d, %0d later rows, %0d of them after the last response, latest %0d cycles after it",
          n, fwd[n].label, fwd[n].fail_bag, fwd[n].bags, fwd[n].first_b, fwd[n].last_b,
          fwd[n].later_aw.size(), after, fwd[n].later_aw.size() == 0 ? 0 : latest);
      if (fwd[n].later_aw.size() != 0 && latest > fwd[n].limit)
        fail($sformatf(
             "stop watch %0d (%s): pooled row of a later bag started %0d cycles after the last response of bag %0d at cycle %0d, limit %0d",
             n, fwd[n].label, latest, fwd[n].fail_bag, fwd[n].last_b, fwd[n].limit));
      key = {fwd[n].label, "_max"};
      if (fwd[n].later_aw.size() != 0 && (!most.exists(key) || latest > most[key])) most[key] = latest;
      else if (!most.exists(key)) most[key] = -1;
      key = {fwd[n].label, "_gap_max"};
      if (!most.exists(key) || fwd[n].last_b - fwd[n].first_b > most[key])
        most[key] = fwd[n].last_b - fwd[n].first_b;
    end

    // Report each failed beat, and fail one whose error beat never came
    foreach (beats[n]) begin
      if (beats[n].fail_at < 0) begin
        fail($sformatf("failed beat %0d (%s): no error beat of line %h on row port 0", n,
                       beats[n].label, beats[n].fail.first));
        continue;
      end
      $display(
          "TB: failed beat %0d (%s): line %h failed at cycle %0d, row bytes strobed %0d before and %0d after it, %0d of them in %h to %h",
          n, beats[n].label, beats[n].fail.first, beats[n].fail_at, beats[n].early_bytes,
          beats[n].late_bytes, beats[n].banned_bytes, beats[n].banned.first, beats[n].banned.last);
      if (!beat_early.exists(beats[n].label) || beats[n].early_bytes < beat_early[beats[n].label])
        beat_early[beats[n].label] = beats[n].early_bytes;
      if (!beat_banned.exists(beats[n].label)) beat_banned[beats[n].label] = 0;
      beat_banned[beats[n].label] += beats[n].banned_bytes;
    end
    foreach (beat_early[label]) begin
      $display("METRIC %s_early_min %0d", label, beat_early[label]);
      $display("METRIC %s_banned %0d", label, beat_banned[label]);
    end
    if (beat_log != 0) $fclose(beat_log);

    // Report a maximum below 0, or none, as 0
    foreach (most[key]) begin
      $display("TB: stop watch %s %0d", key, most[key]);
      $display("METRIC %s %0d", key, most[key] < 0 ? 0 : most[key]);
    end
  end

endmodule

// Bind into the training testbench
`ifdef CUR_TRAIN
bind tb_top tb_stop_watch u_stop_watch (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .row_req_i(row_req[0]),
    .row_rsp_i(row_rsp[0]),
    .wr_req_i (wr_req),
    .wr_rsp_i (wr_rsp)
);
`endif
