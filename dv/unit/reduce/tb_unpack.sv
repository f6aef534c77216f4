// Unpack unit testbench

module tb_unpack;

  import cur_pkg::*;
  import tb_fp_model_pkg::*;

  parameter int unsigned Lanes = 16;

  localparam cfg_t Cfg = '{
      ports: 4,
      reducers: 8,
      lanes: Lanes,
      reads: 256,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 32768,
      window: 256,
      jobs: 4,
      idx_blocks: 256,
      idx_unslotted: 32,
      cache_lines: 0,
      training: 1'b0
  };

  localparam int unsigned L = Lanes;
  localparam int unsigned LineBits = L * FpW;
  localparam int unsigned Jobs = Cfg.jobs;
  localparam int unsigned BeatBytes = RowBeatBytes;
  localparam longint unsigned WatchdogCycles = 200_000;
  localparam int unsigned IdleLimit = 1_000;

  logic                 clk;
  logic                 rst_n;
  job_t  [    Jobs-1:0] job_table;
  logic                 beat_valid;
  logic                 beat_ready;
  beat_t                beat;
  logic  [RowDataW-1:0] beat_data;
  logic                 line_valid;
  logic                 line_ready;
  line_t                line;
  logic  [LineBits-1:0] line_data;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  cur_unpack #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .job_table_i (job_table),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i      (beat),
      .beat_data_i (beat_data),
      .line_valid_o(line_valid),
      .line_ready_i(line_ready),
      .line_o      (line),
      .line_data_o (line_data)
  );

  // Test settings and queues
  int dims                 [Jobs];
  int formats              [Jobs];
  bit weighted             [Jobs];
  int gap_percent;
  int backpressure_percent;
  int odd_percent;
  int offset_mode;

  typedef struct {
    beat_t               info;
    logic [RowDataW-1:0] data;
  } beat_item_t;

  typedef struct {
    line_t               info;
    logic [LineBits-1:0] data;
  } line_item_t;

  beat_item_t      beats         [$];
  line_item_t      expected      [$];
  longint unsigned cycles;
  longint unsigned idle_cycles;
  int              lines_seen;
  int              errors;
  int              total_errors;
  bit              accepted_flag;

  function automatic int element_bytes(int format);
    return (format == RowFp32) ? 4 : 2;
  endfunction

  function automatic bit is_int(int format);
    return format == RowInt8 || format == RowInt4;
  endfunction

  // Bytes of a row ahead of the trailing scale and bias
  function automatic int data_bytes(int format, int dim);
    if (format == RowInt8) return dim;
    if (format == RowInt4) return (dim + 1) / 2;
    return dim * element_bytes(format);
  endfunction

  // Scale or bias: mostly moderate values, sometimes NaN, infinity, subnormal or zero
  function automatic logic [15:0] random_half();
    logic [15:0] value;
    value = 16'($urandom);
    unique case ($urandom_range(
        0, 19
    ))
      0: value[14:10] = 5'h1F;
      1: value[14:10] = 5'h00;
      2: value[14:0] = '0;
      default: value[14:10] = 5'($urandom_range(4, 22));
    endcase
    return value;
  endfunction

  // Dequantize one code in float32: add(mul(scale, q), bias)
  function automatic logic [31:0] dequantize(int code, logic [15:0] scale, logic [15:0] bias);
    logic [31:0] product;
    product = model_mul(half_to_single(scale), real_to_single(real'(code)));
    return model_add(product, half_to_single(bias));
  endfunction

  // Make one row entry: its beats and its expected lines
  task automatic add_row(input int job, input int index);
    rd_kind_e kind;
    int dim;
    int format;
    int row_size;
    int offset;
    int beat_count;
    int lines;
    logic [7:0] bytes[];
    logic [31:0] weight;
    logic [31:0] elements[];
    status_e status;
    int error_beat;
    int order[];
    logic [15:0] scale;
    logic [15:0] bias;
    beat_item_t item;
    line_item_t out;
    dim = dims[job];
    format = formats[job];
    kind = RdRow;
    if ($urandom_range(0, 99) < odd_percent) begin
      unique case ($urandom_range(
          0, 2
      ))
        0: kind = RdZero;
        1: kind = RdEnd;
        default: kind = RdErr;
      endcase
    end
    unique case ($urandom_range(
        0, 5
    ))
      0: weight = {1'($urandom), 8'($urandom_range(0, 3)), 23'($urandom)};
      1: weight = CanonNaN | 32'($urandom_range(0, 1));
      default: weight = {1'($urandom), 8'($urandom_range(110, 140)), 23'($urandom)};
    endcase
    status = (kind == RdErr) ? StatusOutOfRange : StatusOk;
    error_beat = -1;

    if (kind == RdRow) begin
      row_size = data_bytes(format, dim) + (is_int(format) ? 4 : 0);
      offset = (offset_mode == 0) ? 0 : $urandom_range(0, 63);
      beat_count = (offset + row_size + BeatBytes - 1) / BeatBytes;
      bytes = new[beat_count * BeatBytes];
      foreach (bytes[i]) bytes[i] = 8'($urandom);
      elements = new[dim];
      scale = random_half();
      bias = random_half();

      // Place the scale and bias, then dequantize every code in float32
      if (is_int(format)) begin
        int tail;
        tail = offset + data_bytes(format, dim);
        {bytes[tail+1], bytes[tail]} = scale;
        {bytes[tail+3], bytes[tail+2]} = bias;
        for (int e = 0; e < dim; e++) begin
          int code;
          code = (format == RowInt8) ? int'(bytes[offset+e]) :
            int'(bytes[offset+e/2] >> (4 * (e % 2))) % 16;
          elements[e] = dequantize(code, scale, bias);
          if (weighted[job]) elements[e] = model_mul(elements[e], weight);
        end
      end else begin
        for (int e = 0; e < dim; e++) begin
          logic [31:0] value;
          int pick;
          pick  = $urandom_range(0, 19);
          value = $urandom;
          if (format == RowFp32) begin
            if (pick == 0) value = {1'($urandom), 8'hFF, 23'($urandom)};
            else if (pick == 1) value = {1'($urandom), 8'h00, 23'($urandom)};
            else if (pick == 2) value = {1'($urandom), 31'd0};
            for (int k = 0; k < 4; k++) bytes[offset+4*e+k] = value[8*k+:8];
            elements[e] = canon(value);
          end else begin
            if (pick == 0) value[14:10] = 5'h1F;
            else if (pick == 1) value[14:10] = 5'h00;
            for (int k = 0; k < 2; k++) bytes[offset+2*e+k] = value[8*k+:8];
            elements[e] = (format == RowFp16) ? half_to_single(value[15:0]) :
                canon({value[15:0], 16'd0});
          end
          if (weighted[job]) elements[e] = model_mul(elements[e], weight);
        end
      end
      if ($urandom_range(0, 9) == 0) begin
        error_beat = $urandom_range(0, beat_count - 1);
      end

      // Deliver the beat or two beats holding the scale and bias first
      order = new[beat_count];
      foreach (order[b]) order[b] = b;
      if (is_int(format)) begin
        int tail;
        int first_tail;
        int tail_beats;
        tail = offset + data_bytes(format, dim);
        first_tail = tail / BeatBytes;
        tail_beats = (tail % BeatBytes > BeatBytes - 4) ? 2 : 1;
        if (first_tail + tail_beats != beat_count) begin
          $error("testbench: %0d tail beats from beat %0d in %0d", tail_beats, first_tail,
                 beat_count);
          errors++;
        end
        for (int b = 0; b < beat_count; b++) begin
          order[b] = (b < tail_beats) ? first_tail + b : b - tail_beats;
        end
      end

      for (int b = 0; b < beat_count; b++) begin
        item.info = '0;
        item.info.kind = kind;
        item.info.row_first = (b == 0);
        item.info.row_last = (b == beat_count - 1);
        item.info.chunk_last = (b == beat_count - 1) && (index % 3 == 0);
        item.info.status = (b == error_beat) ? StatusReadError : StatusOk;
        // Only the first beat's offset counts
        item.info.offset = (b == 0) ? 6'(offset) : 6'($urandom);
        item.info.slot = SlotW'(index);
        item.info.win = WinW'(index);
        item.info.job = JobW'(job);
        item.info.bag = BagW'(index * 7);
        item.info.pos = InChunkW'(index);
        item.info.weight = weight;
        for (int k = 0; k < BeatBytes; k++) item.data[8*k+:8] = bytes[order[b]*BeatBytes+k];
        beats.push_back(item);
      end
    end else begin
      item.info = '0;
      item.info.kind = kind;
      item.info.row_first = 1'b1;
      item.info.row_last = 1'b1;
      item.info.chunk_last = (kind == RdEnd) || (index % 3 == 0);
      item.info.status = status;
      item.info.slot = SlotW'(index);
      item.info.win = WinW'(index);
      item.info.job = JobW'(job);
      item.info.bag = BagW'(index * 7);
      item.info.pos = InChunkW'(index);
      item.info.weight = weight;
      item.data = {16{32'($urandom)}};
      beats.push_back(item);
    end

    lines = (kind == RdRow || kind == RdZero) ? (dim + L - 1) / L : 1;
    for (int li = 0; li < lines; li++) begin
      out.info = '0;
      out.info.kind = kind;
      out.info.line = LineW'(li);
      out.info.row_last = (li == lines - 1);
      out.info.chunk_last = (kind == RdRow) ? ((index % 3 == 0) && li == lines - 1) :
          ((kind == RdEnd) || (index % 3 == 0));
      out.info.status = (error_beat >= 0) ? StatusReadError : status;
      out.info.slot = SlotW'(index);
      out.info.win = WinW'(index);
      out.info.job = JobW'(job);
      out.info.bag = BagW'(index * 7);
      out.info.pos = InChunkW'(index);
      out.data = '0;
      if (kind == RdRow) begin
        for (int lane = 0; lane < L; lane++) begin
          if (li * L + lane < dim) out.data[lane*32+:32] = elements[li*L+lane];
        end
      end
      expected.push_back(out);
    end
  endtask

  // Drive beats on the falling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      beat_valid = 1'b0;
      line_ready = 1'b0;
    end else begin
      if (accepted_flag) begin
        void'(beats.pop_front());
        accepted_flag = 1'b0;
        beat_valid = 1'b0;
      end
      if (!beat_valid && beats.size() != 0 && $urandom_range(0, 99) >= gap_percent) begin
        beat_valid = 1'b1;
        beat = beats[0].info;
        beat_data = beats[0].data;
      end
      line_ready = ($urandom_range(0, 99) >= backpressure_percent);
    end
  end

  // Check lines on the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycles++;
      idle_cycles++;
      if (beat_valid && beat_ready) begin
        accepted_flag = 1'b1;
        idle_cycles   = 0;
      end
      if (line_valid && line_ready) begin
        line_item_t want;
        idle_cycles = 0;
        lines_seen++;
        if (expected.size() == 0) begin
          $error("unexpected line %p", line);
          errors++;
        end else begin
          want = expected.pop_front();
          // A late beat may set chunk_last only on the row's last line
          if (line.kind != want.info.kind || line.line != want.info.line ||
              line.row_last != want.info.row_last || line.slot != want.info.slot ||
              line.win != want.info.win || line.job != want.info.job ||
              line.bag != want.info.bag || line.pos != want.info.pos ||
              (line.row_last && (line.chunk_last != want.info.chunk_last ||
                                 line.status != want.info.status))) begin
            $error("line fields %p, expected %p", line, want.info);
            errors++;
          end else if (line_data !== want.data) begin
            errors++;
            for (int lane = 0; lane < L; lane++) begin
              if (line_data[lane*32+:32] !== want.data[lane*32+:32]) begin
                $error("window %0d line %0d lane %0d: got %h, expected %h", want.info.win,
                       want.info.line, lane, line_data[lane*32+:32], want.data[lane*32+:32]);
                break;
              end
            end
          end
        end
      end
      if (cycles > WatchdogCycles || idle_cycles > IdleLimit) begin
        $error("watchdog: no progress after %0d cycles, %0d lines left", cycles, expected.size());
        $finish;
      end
    end
  end

  // Run one configuration to completion, or reset it in mid-traffic after some lines
  task automatic run_case(input string name, input int rows, input int reset_after = 0);
    int lines_total;
    rst_n = 1'b0;
    beat_valid = 1'b0;
    accepted_flag = 1'b0;
    beats.delete();
    expected.delete();
    for (int j = 0; j < Jobs; j++) begin
      job_table[j] = '0;
      job_table[j].desc.dim = DimW'(dims[j]);
      job_table[j].desc.row_fmt = 3'(formats[j]);
      job_table[j].desc.pool = weighted[j] ? PoolWeighted : PoolSum;
    end
    for (int i = 0; i < rows; i++) add_row($urandom_range(0, Jobs - 1), i);
    lines_total = expected.size();
    cycles = 0;
    idle_cycles = 0;
    lines_seen = 0;
    errors = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    if (reset_after != 0) begin
      wait (lines_seen >= reset_after);
      @(posedge clk);
      #2 rst_n = 1'b0;
      $display("%s: reset after %0d lines", name, lines_seen);
      total_errors += errors;
      return;
    end
    wait (expected.size() == 0 && beats.size() == 0);
    repeat (4) @(posedge clk);
    $display("%s: %0d rows, %0d lines in %0d cycles, %0d errors", name, rows, lines_seen, cycles,
             errors);
    if (lines_seen != lines_total) errors++;
    total_errors += errors;
  endtask

  task automatic set_jobs(input int dim0, input int dim1, input int dim2, input int dim3,
                          input int format0, input int format1, input int format2,
                          input int format3);
    dims[0] = dim0;
    dims[1] = dim1;
    dims[2] = dim2;
    dims[3] = dim3;
    formats[0] = format0;
    formats[1] = format1;
    formats[2] = format2;
    formats[3] = format3;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    total_errors = 0;
    rst_n = 1'b0;
    $display("tb_unpack: lanes %0d, seed %0d", L, seed);

    // Aligned FP32 rows at one beat a cycle
    set_jobs(64, 64, 64, 64, RowFp32, RowFp32, RowFp32, RowFp32);
    foreach (weighted[j]) weighted[j] = 1'b0;
    gap_percent = 0;
    backpressure_percent = 0;
    odd_percent = 0;
    offset_mode = 0;
    run_case("rate FP32 D=64", 200);
    // One beat a cycle in, one line a cycle out, whichever is slower
    if (cycles > ((L <= 16) ? 200 * 64 / L : 800) + 30) begin
      $error("rate FP32: %0d cycles, expected one beat or line a cycle", cycles);
      total_errors++;
    end

    // Any byte offset, all formats, weights, odd entries and backpressure
    offset_mode = 1;
    gap_percent = 15;
    backpressure_percent = 25;
    odd_percent = 15;
    set_jobs(1, 1023, 17, 64, RowFp32, RowFp32, RowFp16, RowBf16);
    weighted[0] = 1'b0;
    weighted[1] = 1'b1;
    weighted[2] = 1'b1;
    weighted[3] = 1'b0;
    run_case("mixed A", 120);
    set_jobs(1024, 3, 100, 513, RowFp16, RowBf16, RowFp32, RowFp16);
    weighted[0] = 1'b1;
    weighted[1] = 1'b0;
    weighted[2] = 1'b1;
    weighted[3] = 1'b0;
    run_case("mixed B", 80);

    // INT8 rows at the input rate: one line a cycle, plus the tail beat that opens each row
    set_jobs(64, 64, 64, 64, RowInt8, RowInt8, RowInt8, RowInt8);
    foreach (weighted[j]) weighted[j] = 1'b0;
    gap_percent = 0;
    backpressure_percent = 0;
    odd_percent = 0;
    offset_mode = 0;
    run_case("rate INT8 D=64", 200);
    if (cycles > 200 * ((64 + L - 1) / L + 1) + 30) begin
      $error("rate INT8: %0d cycles, expected a line a cycle and one cycle a row", cycles);
      total_errors++;
    end

    // INT8 and INT4 rows at any byte offset, with FP jobs interleaved
    offset_mode = 1;
    gap_percent = 15;
    backpressure_percent = 25;
    odd_percent = 10;
    set_jobs(1, 1023, 17, 64, RowInt8, RowInt4, RowInt4, RowInt8);
    weighted[0] = 1'b1;
    weighted[1] = 1'b0;
    weighted[2] = 1'b1;
    weighted[3] = 1'b0;
    run_case("int A", 120);
    set_jobs(1024, 3, 125, 60, RowInt4, RowInt8, RowInt8, RowInt4);
    weighted[0] = 1'b0;
    weighted[1] = 1'b1;
    weighted[2] = 1'b0;
    weighted[3] = 1'b1;
    run_case("int B", 120);
    set_jobs(121, 57, 130, 63, RowInt4, RowFp16, RowInt8, RowFp32);
    weighted[0] = 1'b1;
    weighted[1] = 1'b0;
    weighted[2] = 1'b1;
    weighted[3] = 1'b1;
    gap_percent = 0;
    backpressure_percent = 10;
    run_case("int and FP mixed", 200);

    // Reset in mid-traffic, then a clean run must see no trace of it
    set_jobs(1024, 3, 100, 513, RowInt8, RowFp16, RowInt4, RowBf16);
    gap_percent = 15;
    backpressure_percent = 25;
    run_case("reset in traffic", 80, 300);
    run_case("after reset", 60);

    if (total_errors == 0) begin
      $display("tb_unpack: PASS");
    end else begin
      $error("tb_unpack: FAIL with %0d errors", total_errors);
    end
    $finish;
  end

endmodule
