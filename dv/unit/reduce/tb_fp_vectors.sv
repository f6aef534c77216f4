// FP32 add, maximum and multiply vector replay

module tb_fp_vectors
  import tb_fp_model_pkg::*;
#(
    parameter int unsigned Lanes = 16
) (
    input  logic clk_i,
    input  logic start_i,
    output logic done_o,
    output int   errors_o,
    output int   checked_o,
    output int   model_errors_o
);

  localparam int unsigned LaneLatency = 4;
  localparam int unsigned MulLatency = 3;
  localparam int unsigned MaxVectors = 1 << 20;

  typedef struct {
    logic [Lanes*32-1:0] a;
    logic [Lanes*32-1:0] b;
    logic [Lanes*32-1:0] y;
    logic [Lanes-1:0]    used;
    int unsigned         op;
  } batch_t;

  logic                en;
  logic                max_op;
  logic [Lanes*32-1:0] a;
  logic [Lanes*32-1:0] b;
  logic [Lanes*32-1:0] lanes_y;
  logic [Lanes*32-1:0] mul_y;

  cur_fp_lanes #(
      .Lanes(Lanes)
  ) u_lanes (
      .clk_i(clk_i),
      .en_i (en),
      .max_i(max_op),
      .a_i  (a),
      .b_i  (b),
      .y_o  (lanes_y)
  );

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_mul
    cur_fp_mul u_mul (
        .clk_i(clk_i),
        .en_i (en),
        .a_i  (a[lane*32+:32]),
        .b_i  (b[lane*32+:32]),
        .y_o  (mul_y[lane*32+:32])
    );
  end

  batch_t batches[$];

  // Read the vector file into batches of one operation
  task automatic load_vectors(input string path);
    int fd;
    int op;
    logic [31:0] va;
    logic [31:0] vb;
    logic [31:0] vy;
    logic [31:0] vm;
    batch_t batch;
    int lane;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open vector file %s", path);
      $finish;
    end
    lane = 0;
    batch.used = '0;
    batch.op = 0;
    while ($fscanf(
        fd, "%h %h %h %h\n", op, va, vb, vy
    ) == 4) begin
      if (lane != 0 && op != int'(batch.op)) begin
        batches.push_back(batch);
        lane = 0;
      end
      if (lane == 0) begin
        batch.used = '0;
        batch.a = '0;
        batch.b = '0;
        batch.y = '0;
        batch.op = op;
      end
      batch.a[lane*32+:32] = va;
      batch.b[lane*32+:32] = vb;
      batch.y[lane*32+:32] = vy;
      batch.used[lane] = 1'b1;
      lane++;
      if (lane == Lanes) begin
        batches.push_back(batch);
        lane = 0;
      end
    end
    if (lane != 0) batches.push_back(batch);
    $fclose(fd);
  endtask

  // Compare one finished batch lane by lane
  task automatic check_batch(input batch_t batch, input logic [Lanes*32-1:0] got);
    for (int lane = 0; lane < Lanes; lane++) begin
      if (batch.used[lane]) begin
        checked_o++;
        if (got[lane*32+:32] !== batch.y[lane*32+:32]) begin
          errors_o++;
          if (errors_o <= 10) begin
            $error("fp op %0d: %h, %h gave %h, expected %h", batch.op, batch.a[lane*32+:32],
                   batch.b[lane*32+:32], got[lane*32+:32], batch.y[lane*32+:32]);
          end
        end
      end
    end
  endtask

  // Issue one batch per enabled cycle; random stalls check that the pipes hold
  initial begin
    string  path;
    batch_t batch;
    batch_t lanes_q[$];
    batch_t mul_q  [$];
    done_o         = 1'b0;
    errors_o       = 0;
    checked_o      = 0;
    model_errors_o = 0;
    en             = 1'b0;
    max_op         = 1'b0;
    a              = '0;
    b              = '0;
    wait (start_i);
    if (!$value$plusargs("vectors=%s", path)) begin
      $error("no +vectors= file given");
      $finish;
    end
    load_vectors(path);
    $display("fp: replaying %0d batches of %0d lanes", batches.size(), Lanes);
    while (batches.size() != 0 || lanes_q.size() != 0 || mul_q.size() != 0) begin
      @(negedge clk_i);
      en = ($urandom_range(0, 7) != 0);
      if (batches.size() != 0) begin
        batch = batches[0];
      end else begin
        batch.used = '0;
        batch.op   = 0;
      end
      a = batch.a;
      b = batch.b;
      max_op = (batch.op == 1);
      @(posedge clk_i);
      #1;
      if (en) begin
        if (batches.size() != 0) void'(batches.pop_front());
        lanes_q.push_back(batch);
        mul_q.push_back(batch);
        if (lanes_q.size() >= LaneLatency) begin
          batch = lanes_q.pop_front();
          if (batch.op != 2) check_batch(batch, lanes_y);
        end
        if (mul_q.size() >= MulLatency) begin
          batch = mul_q.pop_front();
          if (batch.op == 2) check_batch(batch, mul_y);
        end
        // Flush with empty batches until every real one is out
        if (batches.size() == 0 && lanes_q.find_first_index(
            x
            ) with (x.used != '0).size() == 0 && mul_q.find_first_index(
            x
            ) with (x.used != '0).size() == 0) begin
          break;
        end
      end
    end
    $display("fp: %0d results checked, %0d mismatches, %0d testbench model mismatches", checked_o,
             errors_o, model_errors_o);
    done_o = 1'b1;
  end

endmodule
