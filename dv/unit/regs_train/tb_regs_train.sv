// Register block testbench in the training variant: job barrier and backward descriptor checks

module tb_regs_train;

  import cur_pkg::*;

  localparam cfg_t Cfg = CfgTraining;
  localparam int unsigned Jobs = Cfg.jobs;
  localparam int unsigned RingSize = 64;
  localparam int unsigned Watchdog = 500_000;
  localparam longint unsigned DescBase = 64'h0000_0012_3456_7000;
  localparam longint unsigned CplBase = 64'h0000_0034_0000_1000;

  logic                                 clk;
  logic                                 rst_n;
  apb_req_t                             apb_req;
  apb_rsp_t                             apb_rsp;
  logic                                 desc_rd_valid;
  logic                                 desc_rd_ready;
  desc_rd_t                             desc_rd;
  logic                                 desc_beat_valid;
  logic                                 desc_beat_ready;
  desc_beat_t                           desc_beat;
  logic                                 cpl_wr_valid;
  logic                                 cpl_wr_ready;
  cpl_wr_t                              cpl_wr;
  logic                                 cpl_resp_valid;
  logic                                 cpl_resp_err;
  job_t       [Jobs-1:0]                job_table;
  logic                                 job_start_valid;
  logic                                 job_start_ready;
  logic       [JobW-1:0]                job_start;
  logic       [Jobs-1:0]                abort;
  logic                                 done_valid;
  logic                                 done_ready;
  done_t                                done;
  logic       [Rings-1:0]               irq;

  cur_regs #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .apb_req_i        (apb_req),
      .apb_rsp_o        (apb_rsp),
      .desc_rd_valid_o  (desc_rd_valid),
      .desc_rd_ready_i  (desc_rd_ready),
      .desc_rd_o        (desc_rd),
      .desc_beat_valid_i(desc_beat_valid),
      .desc_beat_ready_o(desc_beat_ready),
      .desc_beat_i      (desc_beat),
      .cpl_wr_valid_o   (cpl_wr_valid),
      .cpl_wr_ready_i   (cpl_wr_ready),
      .cpl_wr_o         (cpl_wr),
      .cpl_resp_valid_i (cpl_resp_valid),
      .cpl_resp_err_i   (cpl_resp_err),
      .job_table_o      (job_table),
      .job_start_valid_o(job_start_valid),
      .job_start_ready_i(job_start_ready),
      .job_start_o      (job_start),
      .abort_o          (abort),
      .done_valid_i     (done_valid),
      .done_ready_o     (done_ready),
      .done_i           (done),
      .irq_o            (irq)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  longint  cycle;
  int      errors;
  int      job_count;
  desc_t   descs    [];
  status_e expect_status[];

  // APB accesses
  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    @(negedge clk);
    apb_req = '0;
    apb_req.psel = 1'b1;
    apb_req.pwrite = 1'b1;
    apb_req.paddr = addr;
    apb_req.pwdata = data;
    apb_req.pstrb = 4'hF;
    @(negedge clk);
    apb_req.penable = 1'b1;
    @(negedge clk);
    apb_req = '0;
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    apb_req = '0;
    apb_req.psel = 1'b1;
    apb_req.paddr = addr;
    @(negedge clk);
    apb_req.penable = 1'b1;
    @(posedge clk);
    data = apb_rsp.prdata;
    @(negedge clk);
    apb_req = '0;
  endtask

  // Build a valid forward or backward descriptor, some backward ones with a bad state base
  function automatic desc_t make_desc(int n, output status_e status);
    desc_t d;
    d = '0;
    d.dim = DimW'($urandom_range(1024, 1));
    d.log2_chunk = Log2ChunkW'($urandom_range(12, 4));
    d.row_fmt = 3'd0;
    d.pool = $urandom_range(1, 0) ? PoolSum : PoolMean;
    d.bag_count = $urandom_range(50, 0);
    d.offsets_addr = 64'h1000 * n;
    d.indices_addr = 64'h2000 * n;
    d.op = ($urandom_range(2, 0) == 0) ? OpBackward : OpForward;
    d.adagrad = $urandom_range(1, 0);
    d.state_base = {$urandom, $urandom};
    d.state_base[1:0] = ($urandom_range(2, 0) == 0) ? 2'($urandom_range(3, 1)) : 2'b00;
    status = (d.op == OpBackward && d.adagrad && d.state_base[1:0] != 2'b00) ?
        StatusDescError : StatusOk;
    return d;
  endfunction

  // Serve descriptor reads from the ring image
  bit              desc_taken;
  longint unsigned desc_addr;
  int              serve_index;
  int              serve_beat;

  always @(posedge clk) begin
    if (rst_n && desc_rd_valid && desc_rd_ready) begin
      desc_taken = 1'b1;
      desc_addr  = desc_rd.addr;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      desc_beat_valid = 1'b0;
      if (desc_taken) begin
        serve_index = int'((desc_addr - DescBase) / DescBytes);
        serve_beat  = 0;
        desc_taken  = 1'b0;
      end
      if (serve_beat >= 0) begin
        desc_beat_valid = 1'b1;
        desc_beat.data  = descs[serve_index][IdxDataW*serve_beat+:IdxDataW];
        desc_beat.last  = (serve_beat == DescBeats - 1);
        desc_beat.err   = 1'b0;
        serve_beat++;
        if (serve_beat == DescBeats) serve_beat = -1;
      end
      desc_rd_ready = (serve_beat < 0);
    end
  end

  // Run started jobs for a while and report them done in start order
  int     running [$];
  longint finish  [$];
  bit     backward_run;
  int     overlap;
  int     starts;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && job_start_valid && job_start_ready) begin
      bit backward;
      backward = job_table[job_start].desc.op == OpBackward;
      if (backward && running.size() != 0) begin
        $error("[%0d] backward job started beside %0d running jobs", cycle, running.size());
        errors++;
      end
      foreach (running[k]) begin
        if (job_table[running[k]].desc.op == OpBackward) begin
          $error("[%0d] job started while a backward job runs", cycle);
          errors++;
        end
      end
      running.push_back(job_start);
      finish.push_back(cycle + $urandom_range(60, 5));
      if (running.size() > overlap) overlap = running.size();
      starts++;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      job_start_ready = $urandom_range(3, 0) != 0;
      done_valid = 1'b0;
      if (running.size() != 0 && finish[0] <= cycle) begin
        desc_t d;
        d = job_table[running[0]].desc;
        done = '0;
        done.job = JobW'(running[0]);
        done.status = StatusOk;
        done.bags = d.bag_count;
        done_valid = 1'b1;
        void'(running.pop_front());
        void'(finish.pop_front());
      end
    end
  end

  // Take completion writes and check each record in descriptor order
  int     records;
  longint resp_due;

  always @(negedge clk) begin
    if (rst_n) begin
      cpl_wr_ready = 1'b1;
      cpl_resp_valid = 1'b0;
      cpl_resp_err = 1'b0;
      if (resp_due >= 0 && cycle >= resp_due) begin
        cpl_resp_valid = 1'b1;
        resp_due = -1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && cpl_wr_valid && cpl_wr_ready) begin
      cpl_rec_t rec;
      rec = cpl_wr.rec;
      if (records >= job_count || cpl_wr.addr != CplBase + 16 * (records % RingSize)
          || rec.desc_index != DescIdxW'(records % RingSize)
          || rec.status != expect_status[records]
          || rec.bags_emitted != ((expect_status[records] == StatusOk) ? descs[records].bag_count : 0)) begin
        $error("[%0d] record %0d: status %0h index %0d bags %0d, expected status %0h bags %0d", cycle,
               records, rec.status, rec.desc_index, rec.bags_emitted, expect_status[records],
               descs[records].bag_count);
        errors++;
      end
      records++;
      resp_due = cycle + $urandom_range(8, 1);
    end
  end

  initial begin
    logic [31:0] value;
    longint      start;
    int          backward_jobs;
    int          bad_base;
    if (!$value$plusargs("jobs=%d", job_count)) job_count = 60;
    if (job_count > RingSize - 6) job_count = RingSize - 6;
    errors = 0;
    cycle = 0;
    records = 0;
    resp_due = -1;
    desc_taken = 1'b0;
    serve_beat = -1;
    overlap = 0;
    starts = 0;
    backward_jobs = 0;
    bad_base = 0;
    descs = new[job_count];
    expect_status = new[job_count];
    for (int n = 0; n < job_count; n++) begin
      descs[n] = make_desc(n + 1, expect_status[n]);
      if (descs[n].op == OpBackward) backward_jobs++;
      if (expect_status[n] == StatusDescError) bad_base++;
    end
    apb_req = '0;
    desc_rd_ready = 1'b0;
    desc_beat_valid = 1'b0;
    desc_beat = '0;
    cpl_wr_ready = 1'b0;
    cpl_resp_valid = 1'b0;
    cpl_resp_err = 1'b0;
    job_start_ready = 1'b0;
    done_valid = 1'b0;
    done = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    $display("regs_train test: %0d jobs, %0d backward, %0d with a misaligned state base",
             job_count, backward_jobs, bad_base);

    // Read the build registers
    apb_read(RegBuild1, value);
    if (value != {15'b0, 1'b1, 16'(Cfg.reads)}) begin
      $error("BUILD1 reads %h, expected %h", value, {15'b0, 1'b1, 16'(Cfg.reads)});
      errors++;
    end

    // Set up ring 0 and submit every descriptor
    apb_write(RegRingBase + RingDescBaseLo, DescBase[31:0]);
    apb_write(RegRingBase + RingDescBaseHi, DescBase[63:32]);
    apb_write(RegRingBase + RingDescSize, RingSize);
    apb_write(RegRingBase + RingCplBaseLo, CplBase[31:0]);
    apb_write(RegRingBase + RingCplBaseHi, CplBase[63:32]);
    apb_write(RegRingBase + RingCplSize, RingSize);
    apb_write(RegRingBase + RingCtrl, 32'h1);
    apb_write(RegRingBase + RingDescTail, job_count);
    start = cycle;
    while (records < job_count && cycle - start < Watchdog) @(posedge clk);
    if (records < job_count) begin
      $error("watchdog: %0d of %0d records written", records, job_count);
      errors++;
    end
    $display("%0d records, %0d jobs started, at most %0d running at once", records, starts, overlap);
    if (overlap < 2) begin
      $error("forward jobs never ran side by side");
      errors++;
    end
    if (errors == 0) $display("PASS: regs_train unit test");
    else $error("FAIL: regs_train unit test, %0d errors", errors);
    $finish;
  end

endmodule
