// Testbench memory and bus timing

package tb_mem_pkg;

  localparam int unsigned LineBytes = 64;

  typedef logic [63:0] addr_t;
  typedef logic [LineBytes*8-1:0] line_t;

  // Sparse memory of 64-byte lines
  line_t mem[addr_t];

  // Memory timing, shared by every port
  int unsigned lat_min = 100;
  int unsigned lat_max = 600;
  addr_t slow_lo = '1;
  addr_t slow_hi = '0;
  int unsigned slow_extra = 0;
  int unsigned ar_gap = 0;
  int unsigned r_gap = 0;
  int unsigned w_gap = 0;

  // Read return order: 0 random; 1 released in batches of 128 cycles, even reads of a port first
  int unsigned read_order = 0;

  // Address ranges answered with SLVERR
  addr_t err_lo[$];
  addr_t err_hi[$];

  // Output stream control
  int unsigned tready_pct = 100;
  int unsigned sink_seg = 0;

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
      count++;
    end
    $fclose(fd);
    $display("TB: loaded %0d memory lines from %s", count, path);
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

  function automatic int unsigned latency();
    return $urandom_range(lat_max, lat_min);
  endfunction

  // Extra latency of reads that start in the slow address range
  function automatic int unsigned extra_latency(addr_t addr);
    return (addr >= slow_lo && addr <= slow_hi) ? slow_extra : 0;
  endfunction

  function automatic bit gap(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

endpackage
