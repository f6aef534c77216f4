// Ordered sum replay against a gradient line memory

module tb_sum;

  import cur_pkg::*;
  import cur_update_pkg::*;

  localparam cfg_t Cfg = CfgTraining;
  localparam int unsigned Jobs = Cfg.jobs;
  localparam int unsigned MaxOutstanding = 8;
  localparam int unsigned MeasuredBatches = 2;
  localparam int unsigned MeasuredLatency = 8;

  typedef struct {
    sreq_t          req;
    logic [FpW-1:0] sum;
    int unsigned    dim;
  } request_t;

  typedef struct {
    gline_t line;
    longint due;
  } line_read_t;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  job_t   [     Jobs-1:0] job_table;
  logic                   req_valid;
  logic                   req_ready;
  sreq_t                  req;
  logic                   res_valid;
  logic                   res_ready;
  sres_t                  res;
  logic                   line_valid;
  logic                   line_ready;
  gline_t                 line;
  logic                   gline_valid;
  logic   [LineDataW-1:0] gline_data;
  longint                 cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  cur_update_sum #(
      .Cfg(Cfg)
  ) u_sum (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_table_i  (job_table),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_i        (req),
      .res_valid_o  (res_valid),
      .res_ready_i  (res_ready),
      .res_o        (res),
      .line_valid_o (line_valid),
      .line_ready_i (line_ready),
      .line_o       (line),
      .gline_valid_i(gline_valid),
      .gline_data_i (gline_data)
  );

  // Gradient line memory with random latency, answering in request order
  logic [FpW-1:0] grad[GradSlots][MaxDim];
  line_read_t reads[$];
  int max_latency = 0;
  int fixed_latency = 0;
  bit stalls = 1'b1;
  int outstanding = 0;
  int errors = 0;

  always @(negedge clk) begin
    line_ready = !stalls || ($urandom_range(0, 5) != 0);
  end

  always @(posedge clk) begin
    line_read_t read;
    longint due;
    if (rst_n && line_valid && line_ready) begin
      due = cycle + 1 + fixed_latency + $urandom_range(0, max_latency);
      if (reads.size() != 0 && reads[$].due >= due) due = reads[$].due + 1;
      read.line = line;
      read.due  = due;
      reads.push_back(read);
      outstanding++;
      if (outstanding > MaxOutstanding) begin
        $error("%0d line reads outstanding", outstanding);
        errors++;
      end
    end
  end

  always @(negedge clk) begin
    line_read_t read;
    gline_valid = 1'b0;
    gline_data  = 'x;
    if (reads.size() != 0 && reads[0].due <= cycle) begin
      read = reads.pop_front();
      gline_valid = 1'b1;
      for (int e = 0; e < UpdLanes; e++) begin
        gline_data[e*FpW+:FpW] = grad[read.line.slot][UpdLanes*read.line.line+e];
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && gline_valid) outstanding--;
  end

  // Results in request order
  request_t expected[$];
  int checked = 0;
  longint first_result = -1;
  longint last_result = 0;
  int batch_results = 0;

  always @(negedge clk) begin
    res_ready = !stalls || ($urandom_range(0, 7) != 0);
  end

  always @(posedge clk) begin
    request_t want;
    if (rst_n && res_valid && res_ready) begin
      if (expected.size() == 0) begin
        $error("result %h for entry %h with nothing requested", res.sum, res.entry);
        errors++;
      end else begin
        want = expected.pop_front();
        checked++;
        batch_results++;
        if (first_result < 0) first_result = cycle;
        last_result = cycle;
        if (res.entry !== want.req.entry || res.sum !== want.sum) begin
          errors++;
          if (errors <= 10) begin
            $error("sum of slot %0d (D %0d, scale %h) gave entry %h S %h, expected %h %h",
                   want.req.slot, want.dim, want.req.scale, res.entry, res.sum, want.req.entry,
                   want.sum);
          end
        end
      end
    end
  end

  // Read batches: a job table, then requests with their gradient rows
  int fd;
  int batch = 0;
  string token;

  task automatic run_batch(output bit more);
    string kind;
    int dims[Jobs];
    int chunks[Jobs];
    request_t pending[$];
    request_t request;
    int entry;
    int job;
    int slot;
    logic [31:0] scale;
    logic [31:0] sum;
    logic [31:0] value;
    more = 1'b0;
    if (token != "B") return;
    for (int j = 0; j < Jobs; j++) begin
      void'($fscanf(fd, "%h %h", dims[j], chunks[j]));
      job_table[j] = '0;
      job_table[j].desc.dim = DimW'(dims[j]);
      job_table[j].desc.log2_chunk = Log2ChunkW'(chunks[j]);
    end
    while ($fscanf(
        fd, "%s", token
    ) == 1 && token == "Q") begin
      void'($fscanf(fd, "%h %h %h %h %h", entry, job, slot, scale, sum));
      request.req = '{entry: HazW'(entry), job: JobW'(job), slot: GradSlotW'(slot), scale: scale};
      request.sum = sum;
      request.dim = dims[job];
      void'($fscanf(fd, "%s", kind));
      for (int e = 0; e < dims[job]; e++) begin
        void'($fscanf(fd, "%h", value));
        grad[slot][e] = value;
      end
      pending.push_back(request);
    end
    more = (token == "B");

    // Measured batches run without stalls and with a fixed line latency
    stalls = batch >= MeasuredBatches;
    max_latency = stalls ? 24 : 0;
    fixed_latency = stalls ? 0 : MeasuredLatency;
    first_result = -1;
    batch_results = 0;
    while (pending.size() != 0) begin
      @(negedge clk);
      req_valid = !stalls || ($urandom_range(0, 3) != 0);
      req = pending[0].req;
      @(posedge clk);
      if (req_valid && req_ready) expected.push_back(pending.pop_front());
    end
    @(negedge clk);
    req_valid = 1'b0;
    while (expected.size() != 0) @(negedge clk);
    if (!stalls && batch_results > 1) begin
      $display("sum rate: D %0d, C %0d, line latency %0d: %0d results, %0.2f cycles per result",
               dims[0], 1 << chunks[0], MeasuredLatency + 1, batch_results,
               real'(last_result - first_result) / real'(batch_results - 1));
    end
    $display("sum: batch %0d done, %0d results checked", batch, checked);
    batch++;
  endtask

  initial begin
    string dir;
    bit more;
    req_valid = 1'b0;
    req = '0;
    job_table = '0;
    if (!$value$plusargs("vectors=%s", dir)) begin
      $error("no +vectors= directory given");
      $finish;
    end
    fd = $fopen({dir, "/sum.txt"}, "r");
    if (fd == 0) begin
      $error("cannot open %s/sum.txt", dir);
      $finish;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    void'($fscanf(fd, "%s", token));
    more = 1'b1;
    while (more) run_batch(more);
    $fclose(fd);
    repeat (20) @(negedge clk);

    if (checked == 0 || reads.size() != 0 || outstanding != 0) begin
      $error("%0d results checked, %0d line reads left", checked, reads.size());
      errors++;
    end
    $display("sum: %0d requests checked", checked);
    if (errors == 0) $display("sum: PASS");
    else $error("sum: %0d mismatches", errors);
    $finish;
  end

  // Stop a hung run, at about a hundred times the longest run's cycles
  tb_watchdog #(.Cycles(1_000_000)) u_watchdog (.clk_i(clk));

endmodule
