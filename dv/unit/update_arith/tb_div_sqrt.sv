// Divider and square root vector replay

module tb_div_sqrt;

  import cur_update_pkg::DivLatency;
  import cur_update_pkg::SqrtLatency;

  typedef struct {
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] y;
    longint      issued;
  } vector_t;

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic          div_in_valid;
  logic   [31:0] div_a;
  logic   [31:0] div_b;
  logic          div_out_valid;
  logic   [31:0] div_y;
  logic          sqrt_in_valid;
  logic   [31:0] sqrt_a;
  logic          sqrt_out_valid;
  logic   [31:0] sqrt_y;
  longint        cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  cur_fp_div u_div (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (div_in_valid),
      .a_i        (div_a),
      .b_i        (div_b),
      .out_valid_o(div_out_valid),
      .y_o        (div_y)
  );

  cur_fp_sqrt u_sqrt (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (sqrt_in_valid),
      .a_i        (sqrt_a),
      .out_valid_o(sqrt_out_valid),
      .y_o        (sqrt_y)
  );

  vector_t div_vectors[$];
  vector_t sqrt_vectors[$];
  vector_t div_pending[$];
  vector_t sqrt_pending[$];
  int errors = 0;
  int div_checked = 0;
  int sqrt_checked = 0;

  // Read the vector files
  task automatic load(input string path, input bit two_operands, ref vector_t vectors[$]);
    int fd;
    vector_t vector;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open %s", path);
      $finish;
    end
    vector.b = '0;
    vector.issued = 0;
    if (two_operands) begin
      while ($fscanf(fd, "%h %h %h\n", vector.a, vector.b, vector.y) ==
             3) vectors.push_back(vector);
    end else begin
      while ($fscanf(fd, "%h %h\n", vector.a, vector.y) == 2) vectors.push_back(vector);
    end
    $fclose(fd);
  endtask

  // Check results against the pending queues, including the fixed latency
  always @(posedge clk) begin
    vector_t expected;
    if (rst_n && div_out_valid) begin
      if (div_pending.size() == 0) begin
        $error("divider result %h with nothing issued", div_y);
        errors++;
      end else begin
        expected = div_pending.pop_front();
        div_checked++;
        if (div_y !== expected.y || cycle - expected.issued != DivLatency) begin
          errors++;
          if (errors <= 10) begin
            $error("div %h / %h gave %h after %0d cycles, expected %h after %0d", expected.a,
                   expected.b, div_y, cycle - expected.issued, expected.y, DivLatency);
          end
        end
      end
    end
    if (rst_n && sqrt_out_valid) begin
      if (sqrt_pending.size() == 0) begin
        $error("square root result %h with nothing issued", sqrt_y);
        errors++;
      end else begin
        expected = sqrt_pending.pop_front();
        sqrt_checked++;
        if (sqrt_y !== expected.y || cycle - expected.issued != SqrtLatency) begin
          errors++;
          if (errors <= 10) begin
            $error("sqrt %h gave %h after %0d cycles, expected %h after %0d", expected.a, sqrt_y,
                   cycle - expected.issued, expected.y, SqrtLatency);
          end
        end
      end
    end
  end

  // Issue one operation a cycle with random gaps
  initial begin
    string dir;
    vector_t vector;
    int div_total;
    int sqrt_total;
    div_in_valid  = 1'b0;
    sqrt_in_valid = 1'b0;
    div_a         = '0;
    div_b         = '0;
    sqrt_a        = '0;
    if (!$value$plusargs("vectors=%s", dir)) begin
      $error("no +vectors= directory given");
      $finish;
    end
    load({dir, "/div.txt"}, 1'b1, div_vectors);
    load({dir, "/sqrt.txt"}, 1'b0, sqrt_vectors);
    div_total  = div_vectors.size();
    sqrt_total = sqrt_vectors.size();
    $display("div_sqrt: %0d divider and %0d square root vectors", div_total, sqrt_total);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (div_vectors.size() != 0 || sqrt_vectors.size() != 0) begin
      @(negedge clk);
      div_in_valid  = 1'b0;
      sqrt_in_valid = 1'b0;
      div_a         = $urandom();
      div_b         = $urandom();
      sqrt_a        = $urandom();
      if (div_vectors.size() != 0 && $urandom_range(0, 9) != 0) begin
        vector = div_vectors.pop_front();
        vector.issued = cycle;
        div_pending.push_back(vector);
        div_in_valid = 1'b1;
        div_a        = vector.a;
        div_b        = vector.b;
      end
      if (sqrt_vectors.size() != 0 && $urandom_range(0, 9) != 0) begin
        vector = sqrt_vectors.pop_front();
        vector.issued = cycle;
        sqrt_pending.push_back(vector);
        sqrt_in_valid = 1'b1;
        sqrt_a        = vector.a;
      end
    end
    @(negedge clk);
    div_in_valid  = 1'b0;
    sqrt_in_valid = 1'b0;
    repeat (DivLatency + SqrtLatency) @(negedge clk);

    if (div_checked != div_total || sqrt_checked != sqrt_total) begin
      $error("checked %0d of %0d divider and %0d of %0d square root results", div_checked,
             div_total, sqrt_checked, sqrt_total);
      errors++;
    end
    $display("div: %0d vectors checked, latency %0d", div_checked, DivLatency);
    $display("sqrt: %0d vectors checked, latency %0d", sqrt_checked, SqrtLatency);
    if (errors == 0) $display("div_sqrt: PASS");
    else $error("div_sqrt: %0d mismatches", errors);
    $finish;
  end

  // Stop a hung run, at about a hundred times the longest run's cycles
  tb_watchdog #(.Cycles(1_000_000)) u_watchdog (.clk_i(clk));

endmodule
