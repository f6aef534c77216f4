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
  int              rows_added;

  function automatic int element_bytes(int format);
    if (format == RowFp32) return 4;
    if (format == RowE4m3 || format == RowE5m2) return 1;
    return 2;
  endfunction

  function automatic bit is_fp8(int format);
    return format == RowE4m3 || format == RowE5m2;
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

  // FP8 table of the vector generator
  // The generator takes each code's binary32 value from ml-dtypes and each weighted product from
  // softfloat, so that no expected FP8 value comes from the RTL's own widening.
  localparam int unsigned Fp8Formats = 2;
  localparam int unsigned Fp8MaxWeights = 16;

  typedef logic [31:0] fp8_values_t[256];
  typedef bit fp8_seen_t[256];

  fp8_values_t fp8_value[Fp8Formats];
  fp8_values_t fp8_product[Fp8Formats][Fp8MaxWeights];
  logic [31:0] fp8_weight[$];
  bit fp8_loaded;

  // Codes and offsets checked
  fp8_seen_t fp8_sum_seen[Fp8Formats];
  fp8_seen_t fp8_weight_seen[Fp8Formats][Fp8MaxWeights];
  bit [63:0] fp8_offset_seen[Fp8Formats];

  task automatic load_fp8(input string path);
    int fd;
    int count;
    string kind;
    int format;
    int index;
    int code;
    logic [31:0] value;
    fp8_seen_t have_value[Fp8Formats];
    fp8_seen_t have_product[Fp8Formats][Fp8MaxWeights];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("fp8: cannot open %s", path);
      errors++;
      return;
    end
    forever begin
      count = $fscanf(fd, "%s", kind);
      if (count != 1) break;
      if (kind == "w") begin
        void'($fscanf(fd, "%h %h", index, value));
        if (index != fp8_weight.size() || index >= Fp8MaxWeights) begin
          $error("fp8: weight %0d out of order", index);
          errors++;
        end else begin
          fp8_weight.push_back(value);
        end
      end else if (kind == "t") begin
        void'($fscanf(fd, "%h %h %h", format, code, value));
        fp8_value[format-RowE4m3][code]  = value;
        have_value[format-RowE4m3][code] = 1'b1;
      end else if (kind == "p") begin
        void'($fscanf(fd, "%h %h %h %h", format, index, code, value));
        fp8_product[format-RowE4m3][index][code]  = value;
        have_product[format-RowE4m3][index][code] = 1'b1;
      end else begin
        $error("fp8: unknown line kind %s", kind);
        errors++;
        break;
      end
    end
    $fclose(fd);
    for (int f = 0; f < Fp8Formats; f++) begin
      for (int c = 0; c < 256; c++) begin
        if (!have_value[f][c]) errors++;
        for (int w = 0; w < fp8_weight.size(); w++) if (!have_product[f][w][c]) errors++;
      end
    end
    fp8_loaded = (errors == 0) && (fp8_weight.size() != 0);
    $display("fp8 table: %0d weights from %s, %0d errors", fp8_weight.size(), path, errors);
  endtask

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
  // A sweep row is a real row at offset_pick, holding the codes from code_start up, weighted by
  // the table weight weight_index in a weighted job.
  task automatic add_row(input int job, input int index, input int offset_pick = -1,
                         input int code_start = -1, input int weight_index = -1);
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
    rows_added++;
    kind = RdRow;
    if (offset_pick < 0 && $urandom_range(0, 99) < odd_percent) begin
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
    if (weight_index >= 0) weight = fp8_weight[weight_index];
    status = (kind == RdErr) ? StatusOutOfRange : StatusOk;
    error_beat = -1;

    if (kind == RdRow) begin
      row_size = data_bytes(format, dim) + (is_int(format) ? 4 : 0);
      offset = (offset_pick >= 0) ? offset_pick : (offset_mode == 0) ? 0 : $urandom_range(0, 63);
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
      end else if (is_fp8(format)) begin
        // Look up each code and its product
        int f;
        f = format - RowE4m3;
        fp8_offset_seen[f][offset] = 1'b1;
        for (int e = 0; e < dim; e++) begin
          logic [7:0] code;
          if (code_start >= 0) bytes[offset+e] = 8'(code_start + e);
          code = bytes[offset+e];
          elements[e] = fp8_value[f][code];
          if (!weighted[job]) fp8_sum_seen[f][code] = 1'b1;
          else if (weight_index >= 0) begin
            elements[e] = fp8_product[f][weight_index][code];
            fp8_weight_seen[f][weight_index][code] = 1'b1;
          end else begin
            elements[e] = model_mul(elements[e], weight);
          end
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
      if (offset_pick < 0 && $urandom_range(0, 9) == 0) begin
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
  task automatic run_case(input string name, input int rows, input int reset_after = 0,
                          input int sweep_format = 0);
    int lines_total;
    rst_n = 1'b0;
    beat_valid = 1'b0;
    accepted_flag = 1'b0;
    beats.delete();
    expected.delete();
    rows_added = 0;
    for (int j = 0; j < Jobs; j++) begin
      job_table[j] = '0;
      job_table[j].desc.dim = DimW'(dims[j]);
      job_table[j].desc.row_fmt = 3'(formats[j]);
      job_table[j].desc.pool = weighted[j] ? PoolWeighted : PoolSum;
    end
    if (sweep_format != 0) add_sweep(rows);
    else for (int i = 0; i < rows; i++) add_row($urandom_range(0, Jobs - 1), i);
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
    $display("%s: %0d rows, %0d lines in %0d cycles, %0d errors", name, rows_added, lines_seen,
             cycles, errors);
    if (lines_seen != lines_total) errors++;
    total_errors += errors;
  endtask

  // Sweep every code of one FP8 format
  // Job 0 sums rows of all 256 codes at each offset of the list, and job 1 weights such rows by
  // each table weight. Random rows of jobs 2 and 3 fall between them.
  localparam int SweepOffsets[14] = '{0, 1, 2, 3, 5, 7, 15, 31, 32, 33, 47, 61, 62, 63};

  task automatic add_sweep(input int extra);
    int index;
    int plan  [$];
    foreach (SweepOffsets[k]) plan.push_back(k);
    for (int w = 0; w < fp8_weight.size(); w++) plan.push_back(100 + w);
    for (int k = 0; k < extra; k++) plan.push_back(-1);
    plan.shuffle();
    index = 0;
    foreach (plan[k]) begin
      if (plan[k] < 0) begin
        add_row(2 + $urandom_range(0, 1), index);
      end else if (plan[k] < 100) begin
        add_row(0, index, SweepOffsets[plan[k]], $urandom_range(0, 255));
      end else begin
        add_row(1, index, (7 * (plan[k] - 100) + 1) % 64, $urandom_range(0, 255), plan[k] - 100);
      end
      index++;
    end
  endtask

  // Check that the sweep reached every code and weight
  task automatic check_sweep(input int format);
    int f;
    int missing;
    int odd;
    f = format - RowE4m3;
    missing = 0;
    odd = 0;
    for (int c = 0; c < 256; c++) begin
      if (!fp8_sum_seen[f][c]) missing++;
      for (int w = 0; w < fp8_weight.size(); w++) if (!fp8_weight_seen[f][w][c]) missing++;
    end
    for (int o = 1; o < 64; o += 2) odd += fp8_offset_seen[f][o];
    $display("fp8 sweep %s: %0d codes x (sum and %0d weights) unchecked, %0d odd offsets",
             (format == RowE4m3) ? "E4M3" : "E5M2", missing, fp8_weight.size(), odd);
    if (missing != 0 || odd < 8) total_errors++;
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
    string fp8_path;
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

    // Sweep every FP8 code, summed and weighted, at several offsets and over beats
    if (!$value$plusargs("fp8=%s", fp8_path)) fp8_path = "";
    errors = 0;
    if (fp8_path == "") begin
      $error("fp8: no +fp8 table given");
      total_errors++;
    end else begin
      load_fp8(fp8_path);
      total_errors += errors;
    end
    if (fp8_loaded) begin
      offset_mode = 1;
      gap_percent = 15;
      backpressure_percent = 25;
      odd_percent = 10;
      set_jobs(256, 256, 65, 130, RowE4m3, RowE4m3, RowE4m3, RowE5m2);
      weighted[0] = 1'b0;
      weighted[1] = 1'b1;
      weighted[2] = 1'b1;
      weighted[3] = 1'b0;
      run_case("fp8 E4M3 sweep", 40, 0, RowE4m3);
      check_sweep(RowE4m3);
      set_jobs(256, 256, 1023, 3, RowE5m2, RowE5m2, RowE5m2, RowE4m3);
      weighted[2] = 1'b0;
      weighted[3] = 1'b1;
      run_case("fp8 E5M2 sweep", 40, 0, RowE5m2);
      check_sweep(RowE5m2);

      // Mix FP8 rows with dequantized and FP rows
      set_jobs(64, 121, 1, 1024, RowE4m3, RowInt8, RowE5m2, RowInt4);
      weighted[0] = 1'b1;
      weighted[1] = 1'b0;
      weighted[2] = 1'b1;
      weighted[3] = 1'b1;
      run_case("fp8 and int mixed", 150);
      set_jobs(17, 63, 200, 1000, RowE5m2, RowFp16, RowE4m3, RowFp32);
      weighted[0] = 1'b0;
      weighted[1] = 1'b1;
      weighted[2] = 1'b1;
      weighted[3] = 1'b0;
      run_case("fp8 and FP mixed", 120);

      // Run FP8 rows at a line a cycle, with no cycle for a scale and bias beat
      set_jobs(64, 64, 64, 64, RowE4m3, RowE5m2, RowE4m3, RowE5m2);
      weighted[0] = 1'b1;
      weighted[1] = 1'b0;
      weighted[2] = 1'b0;
      weighted[3] = 1'b1;
      gap_percent = 0;
      backpressure_percent = 0;
      odd_percent = 0;
      offset_mode = 0;
      run_case("rate FP8 D=64", 200);
      if (cycles > 200 * ((64 + L - 1) / L) + 30) begin
        $error("rate FP8: %0d cycles, expected a line a cycle", cycles);
        total_errors++;
      end
    end

    if (total_errors == 0) begin
      $display("tb_unpack: PASS");
    end else begin
      $error("tb_unpack: FAIL with %0d errors", total_errors);
    end
    $finish;
  end

endmodule
