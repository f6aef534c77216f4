// Index-port reads of watched jobs against their records

module tb_job_reads #(
    parameter int unsigned IdW       = 4,
    parameter int unsigned BeatBytes = 16
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           ar_valid_i,
    input logic           ar_ready_i,
    input logic [IdW-1:0] ar_id_i,
    input logic [   63:0] ar_addr_i,
    input logic [    7:0] ar_len_i,
    input logic           r_valid_i,
    input logic           r_ready_i,
    input logic [IdW-1:0] r_id_i,
    input logic           r_last_i,
    input logic           aw_valid_i,
    input logic           aw_ready_i,
    input logic [   63:0] aw_addr_i,
    input logic           w_valid_i,
    input logic           w_ready_i
);
  import tb_mem_pkg::*;

  localparam int unsigned Arrays = 3;

  // A job's record address and its offsets, indices and weights arrays
  typedef struct {
    addr_t       record;
    addr_t       lo[Arrays];
    addr_t       hi[Arrays];
    int unsigned outstanding;
    int unsigned reads;
    longint      first_ar;
    longint      last_ar;
    longint      last_beat;
    longint      written;
  } watch_t;

  watch_t      watches[$];
  longint      cycle = 0;

  // Watch of each outstanding burst, per ID in issue order, and -1 for other bursts
  int          bursts[1<<IdW][$];

  // Every accepted AR, for waiting on a read
  addr_t       log_first[$];
  addr_t       log_last[$];
  longint      log_cycle[$];

  // W beats that came before their AW, and AWs still without their W
  longint      w_early[$];
  int unsigned aw_waiting = 0;

  function automatic void watch(addr_t record, addr_t lo0, addr_t hi0, addr_t lo1, addr_t hi1,
                                addr_t lo2, addr_t hi2);
    watch_t w;
    w.record = record;
    w.lo = '{lo0, lo1, lo2};
    w.hi = '{hi0, hi1, hi2};
    w.outstanding = 0;
    w.reads = 0;
    w.first_ar = -1;
    w.last_ar = -1;
    w.last_beat = -1;
    w.written = -1;
    watches.push_back(w);
  endfunction

  function automatic int owner(addr_t first, addr_t last);
    foreach (watches[i]) begin
      for (int unsigned k = 0; k < Arrays; k++) begin
        if (watches[i].lo[k] <= watches[i].hi[k] && first <= watches[i].hi[k] &&
            watches[i].lo[k] <= last)
          return i;
      end
    end
    return -1;
  endfunction

  // True once an AR that touches [lo, hi] has been accepted
  function automatic bit seen_read(addr_t lo, addr_t hi);
    for (int unsigned k = 0; k < log_first.size(); k++) begin
      if (log_first[k] <= hi && lo <= log_last[k]) begin
        $display("TB: index-port read of %h to %h accepted at cycle %0d", log_first[k], log_last[k],
                 log_cycle[k]);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // True while the port presents an AR that touches [lo, hi], accepted or not
  function automatic bit presenting(addr_t lo, addr_t hi);
    addr_t first;
    first = ar_addr_i & ~addr_t'(BeatBytes - 1);
    if (!ar_valid_i || first > hi || first + addr_t'(BeatBytes) * (ar_len_i + 1) - 1 < lo)
      return 1'b0;
    $display("TB: index-port read of %h presented at cycle %0d, ARREADY %b", first, cycle,
             ar_ready_i);
    return 1'b1;
  endfunction

  // Every watched record written, and the job seen reading
  function automatic void check_all();
    foreach (watches[i]) begin
      $display("TB: job of record %h: %0d index-port reads, first AR at cycle %0d, last AR at %0d, last R beat at %0d, record written at %0d",
               watches[i].record, watches[i].reads, watches[i].first_ar, watches[i].last_ar,
               watches[i].last_beat, watches[i].written);
      if (watches[i].reads == 0)
        fail($sformatf("job of record %h: no index-port read of its arrays seen",
                       watches[i].record));
      if (watches[i].written < 0)
        fail($sformatf("job of record %h: record never written", watches[i].record));
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (bursts[i]) bursts[i].delete();
      foreach (watches[i]) watches[i].outstanding = 0;
      w_early.delete();
      aw_waiting = 0;
    end else begin
      // Retire read beats, which belong to the oldest burst of their ID
      if (r_valid_i && r_ready_i) begin
        int w;
        w = bursts[r_id_i].size() != 0 ? bursts[r_id_i][0] : -1;
        if (w >= 0) begin
          watches[w].last_beat = cycle;
          if (watches[w].written >= 0)
            fail($sformatf(
                 "index-port read beat of the job of record %h at cycle %0d, after its record at cycle %0d",
                 watches[w].record, cycle, watches[w].written));
          if (r_last_i) watches[w].outstanding--;
        end
        if (r_last_i && bursts[r_id_i].size() != 0) void'(bursts[r_id_i].pop_front());
      end

      // Log the reads issued
      if (ar_valid_i && ar_ready_i) begin
        addr_t first;
        addr_t last;
        int w;
        first = ar_addr_i & ~addr_t'(BeatBytes - 1);
        last  = first + addr_t'(BeatBytes) * (ar_len_i + 1) - 1;
        log_first.push_back(first);
        log_last.push_back(last);
        log_cycle.push_back(cycle);
        w = owner(first, last);
        bursts[ar_id_i].push_back(w);
        if (w >= 0) begin
          watches[w].outstanding++;
          watches[w].reads++;
          if (watches[w].first_ar < 0) watches[w].first_ar = cycle;
          watches[w].last_ar = cycle;
          if (watches[w].written >= 0)
            fail($sformatf(
                 "index-port read of %h at cycle %0d in the arrays of the job of record %h, after its record at cycle %0d",
                 first, cycle, watches[w].record, watches[w].written));
        end
      end

      // Time each record write at the earlier of its AW and W handshakes
      if (aw_valid_i && aw_ready_i) begin
        longint at;
        int waiting;
        at = cycle;
        waiting = -1;
        if (ar_valid_i && !ar_ready_i)
          waiting = owner(ar_addr_i & ~addr_t'(BeatBytes - 1),
                          (ar_addr_i & ~addr_t'(BeatBytes - 1)) + addr_t'(BeatBytes) * (ar_len_i + 1) - 1);
        if (w_early.size() != 0) at = w_early.pop_front();
        else aw_waiting++;
        foreach (watches[i]) begin
          if (watches[i].written >= 0 || watches[i].record != aw_addr_i) continue;
          watches[i].written = at;
          if (waiting == i)
            fail($sformatf(
                 "record %h written at cycle %0d while an index-port AR of its job at %h waits for ARREADY",
                 aw_addr_i, at, ar_addr_i));
          else if (watches[i].outstanding != 0)
            fail($sformatf(
                 "record %h written at cycle %0d while %0d index-port reads of its job are outstanding",
                 aw_addr_i, at, watches[i].outstanding));
          else if (watches[i].last_beat >= at || watches[i].last_ar >= at)
            fail($sformatf(
                 "record %h written at cycle %0d, not after its job's last read (AR at %0d, R beat at %0d)",
                 aw_addr_i, at, watches[i].last_ar, watches[i].last_beat));
          else
            $display("TB: record %h written at cycle %0d, after the last read beat of its job (cycle %0d, -1 for none)",
                     aw_addr_i, at, watches[i].last_beat);
        end
      end
      if (w_valid_i && w_ready_i) begin
        if (aw_waiting != 0) aw_waiting--;
        else w_early.push_back(cycle);
      end
    end
    cycle <= cycle + 1;
  end

endmodule
