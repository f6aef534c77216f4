// Testbench memory and bus timing

package tb_mem_pkg;

  localparam int unsigned LineBytes = 64;

  typedef logic [63:0] addr_t;
  typedef logic [LineBytes*8-1:0] line_t;

  // Sparse memory of 64-byte lines, and the image as loaded
  line_t mem[addr_t];
  line_t init_mem[addr_t];

  // Bytes strobed on the training write port
  logic [LineBytes-1:0] wr_touched[addr_t];

  // Memory timing, shared by every port
  int unsigned lat_min = 100;
  int unsigned lat_max = 600;
  addr_t slow_lo = '1;
  addr_t slow_hi = '0;
  int unsigned slow_extra = 0;
  int unsigned ar_gap = 0;
  int unsigned r_gap = 0;
  int unsigned w_gap = 0;

  // Further slow address ranges, each with its own extra latency, and the percent of cycles in
  // which the index port alone holds ARREADY low
  addr_t slow_more_lo[$];
  addr_t slow_more_hi[$];
  int unsigned slow_more_extra[$];
  int unsigned idx_ar_gap = 0;

  // Read return order: 0 random; 1 released in batches of 128 cycles, even reads of a port first
  int unsigned read_order = 0;

  // With keyed timing each memory takes its random draws from numbered streams of its own, which
  // restart from the key at every MEMKEY command, instead of from the simulator's random stream.
  // Jobs that start after the same command then meet the same draws whatever ran before them and
  // whichever simulator runs them.
  bit keyed_timing = 1'b0;
  longint unsigned timing_key = 0;
  int unsigned timing_epoch = 0;

  // Row reads take the data of every beat when their AR is accepted, as a memory that serves a
  // read at once may, instead of when each beat goes out
  bit read_at_ar = 1'b0;

  // Address ranges answered with SLVERR
  addr_t err_lo[$];
  addr_t err_hi[$];

  // Write port timing and address ranges answered with an error response
  int unsigned wr_aw_gap = 0;
  int unsigned wr_w_gap = 0;
  int unsigned wr_b_min = 100;
  int unsigned wr_b_max = 600;
  addr_t werr_lo[$];
  addr_t werr_hi[$];
  logic [1:0] werr_resp[$];

  // Extra response latency of write bursts that start in one address range
  addr_t wslow_lo = '1;
  addr_t wslow_hi = '0;
  int unsigned wslow_extra = 0;

  // Pooled rows of a job cut short: rows below the emitted count are written, the rest never
  typedef struct {
    addr_t       base;
    addr_t       stride;
    int unsigned size;
    int unsigned count;
    int unsigned emitted;
  } cut_t;
  cut_t cuts[$];

  // Output stream control
  int unsigned tready_pct = 100;
  int unsigned sink_seg = 0;

  // Read log of the row ports: beats served per port, and the line, port and cycle of each beat
  localparam int unsigned LogPorts = 4;
  longint now = 0;
  longint served[LogPorts];
  addr_t served_line[$];
  int unsigned served_port[$];
  longint served_cycle[$];

  // Row reads that reached the memory: first line, lines, port and cycle of each AR
  addr_t ar_line[$];
  int unsigned ar_lines[$];
  int unsigned ar_port[$];
  longint ar_cycle[$];

  // Cycle of the last write-port change of each line, and row beats whose data the memory took
  // before such a change and handed over after it
  longint line_written[addr_t];
  longint stale_beats[LogPorts];

  // Row reads with a line that the write port changed while a cache was sure to be looking the
  // read up
  longint written_in_lookup[LogPorts];

  localparam int unsigned MaxErrors = 20;
  int unsigned errors = 0;

  // Count a failure, and stop once the log would only repeat
  int unsigned step = 0;

  function automatic void fail(string msg);
    errors++;
    $error("%s (program line %0d)", msg, step);
    if (errors >= MaxErrors) begin
      $display("TB FAIL: %0d errors, stopping", errors);
      $finish;
    end
  endfunction

  function automatic void load(string path);
    int fd;
    int count;
    addr_t addr;
    line_t data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open memory image %s", path));
      return;
    end
    count = 0;
    while ($fscanf(
        fd, "%h %h", addr, data
    ) == 2) begin
      mem[addr] = data;
      init_mem[addr] = data;
      count++;
    end
    $fclose(fd);
    $display("TB: loaded %0d memory lines from %s", count, path);
  endfunction

  // Replace one whole line at run time, as another writer would
  function automatic void write_line(addr_t addr, line_t value);
    mem[addr&~addr_t'(LineBytes-1)] = value;
  endfunction

  function automatic line_t read_line(addr_t addr);
    addr_t key;
    key = addr & ~addr_t'(LineBytes - 1);
    if (mem.exists(key)) return mem[key];
    return '0;
  endfunction

  function automatic void write_byte(addr_t addr, logic [7:0] value);
    addr_t key;
    line_t line;
    key = addr & ~addr_t'(LineBytes - 1);
    line = read_line(key);
    line[8*(addr-key)+:8] = value;
    mem[key] = line;
  endfunction

  function automatic logic [7:0] read_byte(addr_t addr);
    line_t line;
    line = read_line(addr);
    return line[8*(addr%LineBytes)+:8];
  endfunction

  // Any byte of [addr, addr + bytes) inside an error range
  function automatic bit is_error(addr_t addr, int unsigned bytes);
    foreach (err_lo[i]) begin
      if (addr <= err_hi[i] && err_lo[i] <= addr + bytes - 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Response of a write beat: OKAY, or the response of the first error range that holds its line
  function automatic logic [1:0] write_resp(addr_t line);
    foreach (werr_lo[i]) begin
      if (line <= werr_hi[i] && werr_lo[i] <= line + LineBytes - 1) return werr_resp[i];
    end
    return 2'b00;
  endfunction

  // Mix 64 bits (the splitmix64 finaliser)
  function automatic longint unsigned mix(longint unsigned value);
    longint unsigned z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Draw of the given count from the keyed stream named by salt
  function automatic longint unsigned keyed_draw(longint unsigned salt, longint unsigned count);
    return mix(mix(timing_key ^ salt) ^ count);
  endfunction

  // Extra latency of reads that start in the slow address range
  function automatic int unsigned extra_latency(addr_t addr);
    return (addr >= slow_lo && addr <= slow_hi) ? slow_extra : 0;
  endfunction

  function automatic int unsigned write_extra_latency(addr_t addr);
    return (addr >= wslow_lo && addr <= wslow_hi) ? wslow_extra : 0;
  endfunction

  // Largest extra latency of the further slow ranges that hold the address
  function automatic int unsigned range_latency(addr_t addr);
    int unsigned extra;
    extra = 0;
    foreach (slow_more_lo[i]) begin
      if (addr >= slow_more_lo[i] && addr <= slow_more_hi[i] && slow_more_extra[i] > extra)
        extra = slow_more_extra[i];
    end
    return extra;
  endfunction

  function automatic bit gap(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic line_t init_line(addr_t key);
    if (init_mem.exists(key)) return init_mem[key];
    return '0;
  endfunction

  // Compare one line with the expected image: bytes under either may also keep their loaded value,
  // bytes under skip are free, and the write port must not strobe a byte the image does not name
  function automatic int unsigned check_line(
      addr_t key, line_t expected, logic [LineBytes-1:0] wrote, logic [LineBytes-1:0] either,
      logic [LineBytes-1:0] skip);
    line_t got;
    line_t old;
    logic [LineBytes-1:0] touched;
    int unsigned bad;
    got = read_line(key);
    old = init_line(key);
    touched = wr_touched.exists(key) ? wr_touched[key] : '0;
    bad = 0;
    for (int unsigned j = 0; j < LineBytes; j++) begin
      logic [7:0] g;
      logic [7:0] e;
      g = got[8*j+:8];
      e = expected[8*j+:8];
      if (skip[j]) continue;
      if (touched[j] && !wrote[j] && !either[j]) begin
        bad++;
        if (bad == 1) fail($sformatf("image: stray write at %h, byte %h", key + j, g));
      end else if (g !== e && !(either[j] && g === old[8*j+:8])) begin
        bad++;
        if (bad == 1)
          fail($sformatf(
               "image: byte %h is %h, expected %h%s",
               key + j,
               g,
               e,
               either[j] ? $sformatf(
                   " or %h", old[8*j+:8]
               ) : ""
               ));
      end
    end
    return bad;
  endfunction

  function automatic logic [7:0] read_init_byte(addr_t addr);
    line_t line;
    line = init_line(addr & ~addr_t'(LineBytes - 1));
    return line[8*(addr%LineBytes)+:8];
  endfunction

  function automatic int unsigned check_cut(cut_t cut, line_t named[addr_t]);
    for (int unsigned b = 0; b < cut.count; b++) begin
      for (int unsigned j = 0; j < cut.size; j++) begin
        addr_t a;
        addr_t key;
        logic [7:0] got;
        logic [7:0] want;
        bit written;
        a = cut.base + addr_t'(b) * cut.stride + j;
        key = a & ~addr_t'(LineBytes - 1);
        got = read_byte(a);
        written = wr_touched.exists(key) && wr_touched[key][a-key];
        if (b < cut.emitted) want = named.exists(key) ? named[key][8*(a-key)+:8] : 8'h00;
        else want = read_init_byte(a);
        if (got !== want || (b >= cut.emitted && written)) begin
          fail($sformatf(
               "image: bag %0d of %0d emitted, byte %h of its row is %h, expected %h%s",
               b,
               cut.emitted,
               a,
               got,
               want,
               written ? ", and the row was written" : ""
               ));
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // Compare the whole memory with an expected image file: lines of "address value wrote either skip"
  function automatic void check_image(string path);
    int fd;
    addr_t key;
    line_t value;
    logic [LineBytes-1:0] wrote;
    logic [LineBytes-1:0] either;
    logic [LineBytes-1:0] skip;
    bit listed[addr_t];
    line_t named[addr_t];
    int unsigned lines;
    int unsigned bad;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open expected image %s", path));
      return;
    end
    lines = 0;
    bad   = 0;

    // Check the lines that the image names
    while ($fscanf(
        fd, "%h %h %h %h %h", key, value, wrote, either, skip
    ) == 5) begin
      listed[key] = 1'b1;
      named[key]  = value;
      bad += check_line(key, value, wrote, either, skip);
      lines++;
    end
    $fclose(fd);

    // Check that every other line holds its loaded value
    foreach (mem[a]) begin
      if (!listed.exists(a)) bad += check_line(a, init_line(a), '0, '0, '0);
    end

    // Check the rows of jobs cut short, which the image leaves open
    foreach (cuts[c]) bad += check_cut(cuts[c], named);
    $display("TB: image %s: %0d lines named, %0d lines in memory, %0d bytes differ", path, lines,
             mem.size(), bad);
  endfunction

  // Every line that differs from the loaded image, for comparing builds
  function automatic void dump_changes(string path);
    int fd;
    int unsigned count;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", path));
      return;
    end
    count = 0;
    foreach (mem[a]) begin
      if (mem[a] !== init_line(a)) begin
        $fdisplay(fd, "%h %h", a, mem[a]);
        count++;
      end
    end
    $fclose(fd);
    $display("TB: %0d changed memory lines written to %s", count, path);
  endfunction

endpackage
