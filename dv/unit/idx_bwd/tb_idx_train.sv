// Index unit testbench in the training variant: offsets, bag routing and the backward stream

module tb_idx_train;

  import cur_pkg::*;

  localparam cfg_t Cfg = CfgTraining;
  localparam int unsigned Jobs = Cfg.jobs;
  localparam int unsigned P = Cfg.ports;
  localparam int unsigned Watchdog = 2_000_000;

  // One job with its bags in memory
  class job_c;
    int              serial;
    int              slot;
    desc_t           desc;
    longint unsigned first;
    int              start [];
    int              len   [];
    longint unsigned index [];
    logic     [31:0] weight[];
  endclass

  // One beat waiting for its response
  typedef struct {
    int              id;
    longint unsigned addr;
    bit              last;
    longint          due;
  } beat_due_t;

  logic                          clk;
  logic                          rst_n;
  idx_axi_req_t                  axi_req;
  idx_axi_rsp_t                  axi_rsp;
  job_t         [Jobs-1:0]       job_table;
  logic                          job_start_valid;
  logic                          job_start_ready;
  logic         [JobW-1:0]       job_start;
  logic                          bag_valid;
  bag_t                          bag;
  logic                          bwd_valid;
  logic                          bwd_ready;
  bwd_t                          bwd;

  /* verilator lint_off PINCONNECTEMPTY */
  cur_idx #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .axi_req_o        (axi_req),
      .axi_rsp_i        (axi_rsp),
      .desc_rd_valid_i  (1'b0),
      .desc_rd_ready_o  (),
      .desc_rd_i        ('0),
      .desc_beat_valid_o(),
      .desc_beat_ready_i(1'b1),
      .desc_beat_o      (),
      .cpl_wr_valid_i   (1'b0),
      .cpl_wr_ready_o   (),
      .cpl_wr_i         ('0),
      .cpl_resp_valid_o (),
      .cpl_resp_err_o   (),
      .job_table_i      (job_table),
      .job_start_valid_i(job_start_valid),
      .job_start_ready_o(job_start_ready),
      .job_start_i      (job_start),
      .abort_i          ('0),
      .bag_valid_o      (bag_valid),
      .bag_ready_i      (1'b1),
      .bag_o            (bag),
      .fetch_valid_i    (1'b0),
      .fetch_ready_o    (),
      .fetch_i          ('0),
      .ready_valid_o    (),
      .ready_ready_i    (1'b1),
      .ready_win_o      (),
      .grant_valid_i    (1'b0),
      .grant_ready_o    (),
      .grant_i          ('0),
      .quad_valid_o     (),
      .quad_ready_i     ('1),
      .quad_o           (),
      .bwd_valid_o      (bwd_valid),
      .bwd_ready_i      (bwd_ready),
      .bwd_o            (bwd)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  initial clk = 1'b0;
  always #5 clk = !clk;

  int     job_count;
  longint cycle;
  int     errors;

  // Sparse memory of the index port
  logic [7:0] mem[longint unsigned];

  function automatic logic [7:0] mem_byte(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return addr[7:0] ^ addr[15:8] ^ 8'hA5;
  endfunction

  function automatic void mem_write(longint unsigned addr, int bytes, longint unsigned value);
    for (int k = 0; k < bytes; k++) mem[addr+k] = value[8*k+:8];
  endfunction

  // Build a random forward or backward job
  function automatic job_c make_job(int serial);
    job_c job;
    int   total;
    int   bags;
    int   size;
    int   pick;
    job = new();
    job.serial = serial;
    job.slot = serial % Jobs;
    job.desc = '0;
    job.desc.op = $urandom_range(2, 0) == 0 ? OpForward : OpBackward;
    job.desc.offset64 = $urandom_range(1, 0);
    job.desc.index64 = $urandom_range(1, 0);
    job.desc.weights_en = $urandom_range(1, 0);
    job.desc.pad_en = $urandom_range(1, 0);
    pick = $urandom_range(2, 0);
    job.desc.pool = (pick == 0) ? PoolSum : (pick == 1) ? PoolMean : PoolWeighted;
    if (job.desc.pool == PoolWeighted) job.desc.weights_en = 1'b1;
    job.desc.offsets_addr = {32'((serial + 1) << 8), 32'($urandom) & ~32'h7};
    job.desc.indices_addr = {32'(((serial + 1) << 8) + 64), 32'($urandom) & ~32'h7};
    job.desc.weights_addr = {32'(((serial + 1) << 8) + 128), 32'($urandom) & ~32'h3};
    job.first = $urandom_range(3000, 0);
    bags = $urandom_range(10, 0);
    job.desc.bag_count = bags;
    job.start = new[bags];
    job.len = new[bags];
    total = 0;
    for (int b = 0; b < bags; b++) begin
      job.start[b] = total;
      pick = $urandom_range(9, 0);
      job.len[b] = (pick == 0) ? 0 : (pick == 1) ? $urandom_range(300, 50) : $urandom_range(20, 1);
      total += job.len[b];
    end

    // Write offsets, indices and weights
    size = job.desc.offset64 ? 8 : 4;
    for (int b = 0; b <= bags; b++) begin
      mem_write(job.desc.offsets_addr + b * size, size,
                job.first + ((b == bags) ? total : job.start[b]));
    end
    job.desc.pad_index = $urandom_range(3, 0);
    job.index = new[total];
    job.weight = new[total];
    for (int q = 0; q < total; q++) begin
      job.index[q] = $urandom_range(1, 0) ? $urandom_range(3, 0) :
          (job.desc.index64 ? {$urandom, $urandom} : 64'($urandom));
      job.weight[q] = $urandom;
      mem_write(job.desc.indices_addr + (job.first + q) * (job.desc.index64 ? 8 : 4),
                job.desc.index64 ? 8 : 4, job.index[q]);
      mem_write(job.desc.weights_addr + (job.first + q) * 4, 4, 64'(job.weight[q]));
    end
    return job;
  endfunction

  // Start jobs in slots whose previous job has ended
  job_c jobs     [$];
  bit   slot_busy[Jobs];
  int   started;
  bit   start_taken;

  always @(negedge clk) begin
    if (rst_n) begin
      if (!job_start_valid || start_taken) begin
        job_start_valid = 1'b0;
        if (started < job_count && !slot_busy[started%Jobs] && $urandom_range(3, 0) == 0) begin
          job_c job;
          job = make_job(started);
          jobs.push_back(job);
          slot_busy[job.slot] = 1'b1;
          job_table[job.slot].desc = job.desc;
          job_start = JobW'(job.slot);
          job_start_valid = 1'b1;
          started++;
        end
      end
      start_taken = 1'b0;
      bwd_ready = $urandom_range(4, 0) != 0;
    end
  end

  // Answer reads per ID in order, in any order across IDs
  beat_due_t due      [$];
  longint    last_due [16];

  always @(negedge clk) begin
    if (rst_n) begin
      axi_rsp.ar_ready = $urandom_range(3, 0) != 0;
      if (!axi_rsp.r_valid || axi_req.r_ready) begin
        int ready[$];
        ready.delete();
        axi_rsp.r_valid = 1'b0;
        for (int k = 0; k < due.size(); k++) begin
          bit older;
          older = 1'b0;
          for (int m = 0; m < k; m++) if (due[m].id == due[k].id) older = 1'b1;
          if (!older && due[k].due <= cycle) ready.push_back(k);
        end
        if (ready.size() != 0 && $urandom_range(4, 0) != 0) begin
          int        pick;
          beat_due_t d;
          pick = ready[$urandom_range(ready.size() - 1, 0)];
          d = due[pick];
          due.delete(pick);
          axi_rsp.r_valid = 1'b1;
          axi_rsp.r.id = IdxIdW'(d.id);
          axi_rsp.r.last = d.last;
          axi_rsp.r.resp = AxiRespOkay;
          for (int k = 0; k < 16; k++) axi_rsp.r.data[8*k+:8] = mem_byte(d.addr + k);
        end
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (job_start_valid && job_start_ready) start_taken = 1'b1;
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        int lat;
        lat = $urandom_range(120, 2);
        if (!(axi_req.ar.id inside {IdxIdOffsets, IdxIdIndices, IdxIdWeights})
            || axi_req.ar.addr[3:0] != 4'h0
            || (axi_req.ar.addr & 64'hFFF) + (64'(axi_req.ar.len) + 1) * 16 > 64'h1000) begin
          $error("[%0d] bad read id %0d addr %h len %0d", cycle, axi_req.ar.id, axi_req.ar.addr,
                 axi_req.ar.len);
          errors++;
        end
        for (int k = 0; k <= axi_req.ar.len; k++) begin
          beat_due_t d;
          d.id = axi_req.ar.id;
          d.addr = axi_req.ar.addr + 16 * k;
          d.last = (k == axi_req.ar.len);
          d.due = cycle + lat;
          if (d.due < last_due[d.id]) d.due = last_due[d.id];
          last_due[d.id] = d.due;
          due.push_back(d);
        end
      end
    end
  end

  // Check forward bags and backward entries, each in job order
  int  fwd_job;
  int  fwd_bag;
  int  bwd_job;
  int  bwd_bag;
  int  bwd_pos;
  int  bag_count;
  int  jobs_done;
  longint entries;

  function automatic int next_of(int from, op_e op);
    for (int k = from; k < jobs.size(); k++) begin
      if (jobs[k].desc.op == op) return k;
    end
    return -1;
  endfunction

  task automatic finish_job(job_c job);
    slot_busy[job.slot] = 1'b0;
    jobs_done++;
    $display("[%0d] job %0d %0s done: %0d bags", cycle, job.serial,
             job.desc.op == OpBackward ? "backward" : "forward", job.desc.bag_count);
  endtask

  always @(posedge clk) begin
    if (rst_n && bag_valid) begin
      job_c job;
      bit   bad;
      fwd_job = next_of(fwd_job, OpForward);
      if (fwd_job < 0) begin
        $error("[%0d] bag of job slot %0d with no forward job running", cycle, bag.job);
        errors++;
        fwd_job = 0;
      end else begin
        job = jobs[fwd_job];
        bad = bag.job !== JobW'(job.slot);
        if (fwd_bag < job.desc.bag_count) begin
          bad |= bag.last !== 1'b0 || bag.bag !== BagW'(fwd_bag)
              || bag.start !== PosW'(job.first + job.start[fwd_bag])
              || bag.len !== LenW'(job.len[fwd_bag]);
          fwd_bag++;
        end else begin
          bad |= bag.last !== 1'b1 || bag.status !== StatusOk || bag.bag !== job.desc.bag_count;
          finish_job(job);
          fwd_job++;
          fwd_bag = 0;
        end
        if (bad) begin
          $error("[%0d] forward job %0d bag %0d: got last %0d bag %0d start %0d len %0d", cycle,
                 job.serial, fwd_bag, bag.last, bag.bag, bag.start, bag.len);
          errors++;
        end
      end
    end
    if (rst_n && bwd_valid && bwd_ready) begin
      job_c job;
      bit   bad;
      bwd_job = next_of(bwd_job, OpBackward);
      if (bwd_job < 0) begin
        $error("[%0d] backward entry with no backward job running", cycle);
        errors++;
        bwd_job = 0;
      end else begin
        job = jobs[bwd_job];
        bad = bwd.job !== JobW'(job.slot);
        if (bwd_bag < job.desc.bag_count && job.len[bwd_bag] == 0) begin
          bad |= bwd.kind !== BwdEmpty || bwd.bag !== BagW'(bwd_bag);
          bwd_bag++;
        end else if (bwd_bag < job.desc.bag_count) begin
          int              q;
          longint unsigned index;
          q = job.start[bwd_bag] + bwd_pos;
          index = job.index[q];
          if (bwd_pos == 0) begin
            bag_count = 0;
            for (int p = 0; p < job.len[bwd_bag]; p++) begin
              if (!(job.desc.pad_en && job.index[job.start[bwd_bag]+p] == job.desc.pad_index))
                bag_count++;
            end
          end
          bad |= bwd.kind !== BwdIndex || bwd.bag !== BagW'(bwd_bag) || bwd.pos !== 32'(bwd_pos)
              || bwd.bag_last !== (bwd_pos == job.len[bwd_bag] - 1) || bwd.err !== 1'b0
              || bwd.index !== index
              || bwd.weight !== (job.desc.weights_en ? job.weight[q] : 32'h0)
              || bwd.count !== LenW'((job.desc.pool == PoolMean) ? bag_count : 0);
          entries++;
          bwd_pos++;
          if (bwd_pos == job.len[bwd_bag]) begin
            bwd_pos = 0;
            bwd_bag++;
          end
        end else begin
          bad |= bwd.kind !== BwdEnd || bwd.status !== StatusOk || bwd.bag !== job.desc.bag_count;
          finish_job(job);
          bwd_job++;
          bwd_bag = 0;
          bwd_pos = 0;
        end
        if (bad) begin
          $error("[%0d] backward job %0d bag %0d pos %0d: got kind %0d bag %0d pos %0d index %h",
                 cycle, job.serial, bwd_bag, bwd_pos, bwd.kind, bwd.bag, bwd.pos, bwd.index);
          errors++;
        end
      end
    end
  end

  initial begin
    longint start;
    if (!$value$plusargs("jobs=%d", job_count)) job_count = 30;
    errors = 0;
    cycle = 0;
    started = 0;
    start_taken = 1'b0;
    jobs_done = 0;
    entries = 0;
    fwd_job = 0;
    fwd_bag = 0;
    bwd_job = 0;
    bwd_bag = 0;
    bwd_pos = 0;
    job_table = '0;
    job_start_valid = 1'b0;
    job_start = '0;
    axi_rsp = '0;
    bwd_ready = 1'b0;
    for (int j = 0; j < Jobs; j++) slot_busy[j] = 1'b0;
    for (int k = 0; k < 16; k++) last_due[k] = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    $display("idx_train test: %0d jobs", job_count);
    start = cycle;
    while (jobs_done < job_count && cycle - start < Watchdog) @(posedge clk);
    if (jobs_done < job_count) begin
      $error("watchdog: %0d of %0d jobs done", jobs_done, job_count);
      errors++;
    end
    repeat (50) @(posedge clk);
    if (due.size() != 0) begin
      $error("%0d beats not answered at the end", due.size());
      errors++;
    end
    $display("backward entries: %0d", entries);
    if (errors == 0) $display("PASS: idx_train unit test");
    else $error("FAIL: idx_train unit test, %0d errors", errors);
    $finish;
  end

endmodule
