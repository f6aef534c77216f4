// Adagrad rate chain vector replay

module tb_rate;

  import cur_pkg::*;
  import cur_update_pkg::*;

  typedef struct {
    rate_in_t  in;
    rate_out_t out;
    longint    issued;
  } vector_t;

  logic      clk = 1'b0;
  logic      rst_n = 1'b0;
  logic      in_valid;
  rate_in_t  in;
  logic      out_valid;
  rate_out_t out;
  longint    cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  cur_update_rate u_rate (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_i       (in),
      .out_valid_o(out_valid),
      .out_o      (out)
  );

  vector_t vectors[$];
  vector_t pending[$];
  int errors = 0;
  int checked = 0;

  // Read the vector file, tagging each vector with an entry
  task automatic load(input string path);
    int fd;
    logic [31:0] sum;
    logic [31:0] state;
    logic [31:0] lr;
    logic [31:0] eps;
    logic [31:0] dim;
    logic [31:0] new_state;
    logic [31:0] rate;
    vector_t vector;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open %s", path);
      $finish;
    end
    while ($fscanf(
        fd, "%h %h %h %h %h %h %h\n", sum, state, lr, eps, dim, new_state, rate
    ) == 7) begin
      vector.in = '{
          entry: HazW'(vectors.size() * 37),
          sum: sum,
          state: state,
          lr: lr,
          eps: eps,
          dim: DimW'(dim)
      };
      vector.out = '{entry: vector.in.entry, state: new_state, rate: rate};
      vector.issued = 0;
      vectors.push_back(vector);
    end
    $fclose(fd);
  endtask

  // Check each result and its latency
  always @(posedge clk) begin
    vector_t expected;
    if (rst_n && out_valid) begin
      if (pending.size() == 0) begin
        $error("rate result with nothing issued");
        errors++;
      end else begin
        expected = pending.pop_front();
        checked++;
        if (out !== expected.out || cycle - expected.issued != RateLatency) begin
          errors++;
          if (errors <= 10) begin
            $error(
                "rate S %h s %h lr %h eps %h D %0d gave entry %h state %h rate %h after %0d cycles, expected %h %h %h after %0d",
                expected.in.sum, expected.in.state, expected.in.lr, expected.in.eps,
                expected.in.dim, out.entry, out.state, out.rate, cycle - expected.issued,
                expected.out.entry, expected.out.state, expected.out.rate, RateLatency);
          end
        end
      end
    end
  end

  // Issue one operation a cycle with random gaps
  initial begin
    string dir;
    vector_t vector;
    int total;
    in_valid = 1'b0;
    in = '0;
    if (!$value$plusargs("vectors=%s", dir)) begin
      $error("no +vectors= directory given");
      $finish;
    end
    load({dir, "/rate.txt"});
    total = vectors.size();
    $display("rate: %0d vectors, latency %0d", total, RateLatency);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (vectors.size() != 0) begin
      @(negedge clk);
      in_valid = 1'b0;
      in = rate_in_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
      if ($urandom_range(0, 7) != 0) begin
        vector = vectors.pop_front();
        vector.issued = cycle;
        pending.push_back(vector);
        in_valid = 1'b1;
        in = vector.in;
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (RateLatency + 2) @(negedge clk);

    if (checked != total) begin
      $error("checked %0d of %0d rate results", checked, total);
      errors++;
    end
    $display("rate: %0d vectors checked", checked);
    if (errors == 0) $display("rate: PASS");
    else $error("rate: %0d mismatches", errors);
    $finish;
  end

  // Stop a hung run, at about a hundred times the longest run's cycles
  tb_watchdog #(.Cycles(1_000_000)) u_watchdog (.clk_i(clk));

endmodule
