// Reorder buffer testbench for update reads on port 0 and the cache's side bits

module tb_rob_upd;

  import cur_pkg::*;

  localparam cfg_t Cfg = CfgTraining;
  localparam int unsigned R = Cfg.reducers;
  localparam int unsigned Watchdog = 1_000_000;
  localparam int unsigned JobInt8 = 0;
  localparam int unsigned JobFp32 = 1;
  localparam int unsigned JobFp32NoAlloc = 2;

  // One expected beat, in the order of the reads
  typedef struct {
    bit                  upd;
    int                  reducer;
    beat_t               beat;
    logic [RowDataW-1:0] data;
  } expect_t;

  // One beat of an issued burst
  typedef struct {
    int              id;
    longint unsigned addr;
    bit              last;
    int              read;
    int              beat;
  } pending_t;

  logic                           clk;
  logic                           rst_n;
  job_t         [Cfg.jobs-1:0]    job_table;
  logic                           rd_valid;
  logic                           rd_ready;
  rd_t                            rd;
  row_axi_req_t                   axi_req;
  cache_ar_t                      ar_side;
  row_axi_rsp_t                   axi_rsp;
  logic         [       R-1:0]    beat_valid;
  logic         [       R-1:0]    beat_ready;
  beat_t                          beat;
  logic         [RowDataW-1:0]    beat_data;
  logic                           upd_beat_valid;
  logic                           upd_beat_ready;

  cur_rob #(
      .Cfg (Cfg),
      .Port(0)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .job_table_i     (job_table),
      .rd_valid_i      (rd_valid),
      .rd_ready_o      (rd_ready),
      .rd_i            (rd),
      .axi_req_o       (axi_req),
      .ar_side_o       (ar_side),
      .axi_rsp_i       (axi_rsp),
      .beat_valid_o    (beat_valid),
      .beat_ready_i    (beat_ready),
      .beat_o          (beat),
      .beat_data_o     (beat_data),
      .upd_beat_valid_o(upd_beat_valid),
      .upd_beat_ready_i(upd_beat_ready)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  longint   cycle;
  int       errors;
  int       reads;
  int       issued;
  int       upd_beats;
  int       reducer_beats;
  int       fail_pct;
  bit       rd_taken;
  expect_t  expected [$];
  rd_t      read_of  [int];
  pending_t pending  [$];
  bit       fail_of  [int][int];

  // Row data of a beat, from its address
  function automatic logic [RowDataW-1:0] row_data(longint unsigned addr);
    logic [RowDataW-1:0] data;
    for (int k = 0; k < RowDataW / 32; k++) data[32*k+:32] = 32'(addr) ^ (32'(k) * 32'h9E37_79B9);
    return data;
  endfunction

  // Build a random read: an update read of the INT8 job, or a reducer read of the FP32 job
  function automatic rd_t make_read();
    rd_t r;
    r = '0;
    r.upd = $urandom_range(1, 0);
    r.kind = RdRow;
    if (!r.upd && $urandom_range(5, 0) == 0) r.kind = rd_kind_e'($urandom_range(3, 1));
    r.addr = {32'($urandom_range(255, 0)), $urandom} & ~64'h3F;
    r.len = 8'($urandom_range(7, 0));
    r.row_first = $urandom_range(1, 0);
    r.row_last = $urandom_range(1, 0);
    r.chunk_last = $urandom_range(1, 0);
    r.offset = 6'($urandom);
    r.reducer = r.upd ? '0 : RedW'(4 * $urandom_range(1, 0));
    r.slot = r.upd ? SlotW'($urandom_range(2, 0)) : SlotW'($urandom);
    r.win = WinW'($urandom);
    r.job = JobW'(r.upd ? JobInt8 : ($urandom_range(1, 0) ? JobFp32 : JobFp32NoAlloc));
    r.bag = $urandom;
    r.pos = InChunkW'($urandom);
    r.status = (r.kind == RdErr) ? StatusOutOfRange : StatusOk;
    r.weight = $urandom;
    return r;
  endfunction

  // Drive reads, and answer bursts out of order with random errors
  always @(negedge clk) begin
    if (rst_n) begin
      if (!rd_valid || rd_taken) begin
        rd_valid = 1'b0;
        if (issued < reads && $urandom_range(3, 0) != 0) begin
          rd = make_read();
          rd_valid = 1'b1;
        end
      end
      rd_taken = 1'b0;
      axi_rsp.ar_ready = $urandom_range(3, 0) != 0;
      axi_rsp.r_valid = 1'b0;
      if (pending.size() != 0 && $urandom_range(3, 0) != 0) begin
        int       pick;
        pending_t p;
        pick = $urandom_range(pending.size() - 1, 0);
        // Keep the beats of one burst in order: answer the oldest beat of the chosen read
        for (int k = 0; k < pending.size(); k++) begin
          if (pending[k].id == pending[pick].id) begin
            pick = k;
            break;
          end
        end
        p = pending[pick];
        pending.delete(pick);
        axi_rsp.r_valid = 1'b1;
        axi_rsp.r.id = RowIdW'(p.id);
        axi_rsp.r.last = p.last;
        axi_rsp.r.data = row_data(p.addr);
        axi_rsp.r.resp = ($urandom_range(99, 0) < fail_pct) ? AxiRespSlverr : AxiRespOkay;
        fail_of[p.read][p.beat] = axi_rsp.r.resp != AxiRespOkay;
      end
      upd_beat_ready = $urandom_range(2, 0) != 0;
      beat_ready = R'($urandom);
    end
  end

  // Record accepted reads and their expected beats
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && rd_valid && rd_ready) begin
      int beats;
      rd_taken = 1'b1;
      beats = (rd.kind == RdRow) ? rd.len + 1 : 1;
      read_of[issued] = rd;
      for (int k = 0; k < beats; k++) begin
        expect_t e;
        e.upd = rd.upd;
        e.reducer = rd.reducer;
        e.beat = '0;
        e.beat.kind = rd.kind;
        e.beat.row_first = rd.row_first && (k == 0);
        e.beat.row_last = rd.row_last && (k == beats - 1);
        e.beat.chunk_last = rd.chunk_last;
        e.beat.status = rd.status;
        e.beat.offset = rd.offset;
        e.beat.slot = rd.slot;
        e.beat.win = rd.win;
        e.beat.job = rd.job;
        e.beat.bag = rd.bag;
        e.beat.pos = rd.pos;
        e.beat.weight = rd.weight;
        e.data = (rd.kind == RdRow) ? row_data(rd.addr + 64 * k) : '0;
        expected.push_back(e);
      end
      issued++;
    end
  end

  // Queue the beats of each burst as the port takes it
  int ar_read [int];
  int row_reads;
  int side_seen [3];

  always @(posedge clk) begin
    if (rst_n && axi_req.ar_valid && axi_rsp.ar_ready) begin
      int read;
      read = -1;
      for (int k = row_reads; k < issued; k++) begin
        if (read_of[k].kind == RdRow) begin
          read = k;
          break;
        end
      end
      if (read < 0 || axi_req.ar.addr != read_of[read].addr
          || axi_req.ar.len != read_of[read].len || axi_req.ar.size != 3'd6) begin
        $error("[%0d] burst at %h len %0d does not match the next row read", cycle,
               axi_req.ar.addr, axi_req.ar.len);
        errors++;
      end else begin
        cache_ar_t side;

        // Gradient reads skip the cache, and a no-allocate job looks up without allocating
        side.lookup = !(read_of[read].upd && read_of[read].slot == UpdRdGrad);
        side.alloc  = side.lookup && !job_table[read_of[read].job].desc.cache_no_alloc;
        if (ar_side !== side) begin
          $error("[%0d] burst at %h: side bits lookup %0d alloc %0d, expected %0d %0d", cycle,
                 axi_req.ar.addr, ar_side.lookup, ar_side.alloc, side.lookup, side.alloc);
          errors++;
        end
        side_seen[side.lookup ? (side.alloc ? 2 : 1) : 0]++;
        for (int k = 0; k <= axi_req.ar.len; k++) begin
          pending_t p;
          p.id = axi_req.ar.id;
          p.addr = axi_req.ar.addr + 64 * k;
          p.last = (k == axi_req.ar.len);
          p.read = read;
          p.beat = k;
          pending.push_back(p);
        end
        row_reads = read + 1;
      end
    end
  end

  // Check each delivered beat against the oldest expected one
  int read_at;
  int beat_at;

  always @(posedge clk) begin
    bit      upd_take;
    int      taken;
    int      port;
    expect_t e;
    if (rst_n) begin
      upd_take = upd_beat_valid && upd_beat_ready;
      taken = 0;
      port = -1;
      for (int r = 0; r < R; r++) begin
        if (beat_valid[r] && beat_ready[r]) begin
          taken++;
          port = r;
        end
      end
      if ($countones({upd_beat_valid, beat_valid}) > 1) begin
        $error("[%0d] more than one beat valid", cycle);
        errors++;
      end
      if (upd_take || taken != 0) begin
        if (expected.size() == 0) begin
          $error("[%0d] beat with none expected", cycle);
          errors++;
        end else begin
          e = expected.pop_front();
          while (read_of[read_at].kind != RdRow ? beat_at > 0 : beat_at > read_of[read_at].len) begin
            read_at++;
            beat_at = 0;
          end
          if (read_of[read_at].kind == RdRow && fail_of[read_at][beat_at]) begin
            e.beat.status = StatusReadError;
          end
          beat_at++;
          if (e.upd != upd_take || (!e.upd && port != e.reducer) || beat !== e.beat
              || beat_data !== e.data) begin
            $error("[%0d] read %0d: expected %s beat kind %0d status %0h slot %0d win %0d", cycle,
                   read_at, e.upd ? "update" : "reducer", e.beat.kind, e.beat.status, e.beat.slot,
                   e.beat.win);
            $display("  got %s beat kind %0d status %0h slot %0d win %0d first %0d last %0d",
                     upd_take ? "update" : "reducer", beat.kind, beat.status, beat.slot, beat.win,
                     beat.row_first, beat.row_last);
            errors++;
          end
          if (upd_take) upd_beats++;
          else reducer_beats++;
        end
      end
    end
  end

  initial begin
    longint start;
    if (!$value$plusargs("reads=%d", reads)) reads = 2000;
    if (!$value$plusargs("fail=%d", fail_pct)) fail_pct = 5;
    errors = 0;
    cycle = 0;
    issued = 0;
    row_reads = 0;
    read_at = 0;
    beat_at = 0;
    upd_beats = 0;
    reducer_beats = 0;
    job_table = '0;
    job_table[JobInt8].desc.row_fmt = RowInt8;
    job_table[JobInt8].desc.dim = DimW'(200);
    job_table[JobFp32].desc.row_fmt = RowFp32;
    job_table[JobFp32].desc.dim = DimW'(64);
    job_table[JobFp32NoAlloc].desc.row_fmt = RowFp32;
    job_table[JobFp32NoAlloc].desc.dim = DimW'(64);
    job_table[JobFp32NoAlloc].desc.cache_no_alloc = 1'b1;
    rd_valid = 1'b0;
    rd_taken = 1'b0;
    rd = '0;
    axi_rsp = '0;
    beat_ready = '0;
    upd_beat_ready = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    $display("rob_upd test: %0d reads, %0d%% beats failing", reads, fail_pct);
    start = cycle;
    while ((issued < reads || expected.size() != 0) && cycle - start < Watchdog) @(posedge clk);
    if (expected.size() != 0) begin
      $error("watchdog: %0d of %0d reads issued, %0d beats outstanding", issued, reads,
             expected.size());
      errors++;
    end
    $display("delivered %0d update beats and %0d reducer beats", upd_beats, reducer_beats);
    if (upd_beats == 0 || reducer_beats == 0) begin
      $error("a beat kind was never delivered");
      errors++;
    end
    $display("side bits: %0d without lookup, %0d no-allocate, %0d allocating bursts",
             side_seen[0], side_seen[1], side_seen[2]);
    if (side_seen[0] == 0 || side_seen[1] == 0 || side_seen[2] == 0) begin
      $error("a side bit case was never issued");
      errors++;
    end
    if (errors == 0) $display("PASS: rob_upd unit test");
    else $error("FAIL: rob_upd unit test, %0d errors", errors);
    $finish;
  end

endmodule
