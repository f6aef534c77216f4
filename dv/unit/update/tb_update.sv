// Update unit testbench

module tb_update #(
    parameter int unsigned Dim     = 16,
    parameter bit          Adagrad = 1'b0,
    parameter int unsigned Pool    = 0,
    parameter bit          Bf16    = 1'b0,
    parameter int unsigned Latency = 60
);

  import cur_pkg::*;
  import cur_update_pkg::*;

  localparam cfg_t Cfg = CfgTraining;
  localparam int unsigned Rows = 48;
  localparam logic [63:0] TableBase = 64'h0001_0000;
  localparam logic [63:0] GradBase = 64'h0010_0020;
  localparam logic [63:0] StateBase = 64'h0020_0000;
  localparam int unsigned RowStride = 4 * Dim + 64;
  localparam int unsigned GradStride = 4 * Dim + 8;
  localparam int unsigned Watchdog = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  job_t    [Cfg.jobs-1:0] job_table;
  logic    [Cfg.jobs-1:0] abort = '0;
  logic                   bwd_valid = 1'b0;
  logic                   bwd_ready;
  bwd_t                   bwd;
  logic                   rd_valid;
  logic                   rd_ready = 1'b0;
  rd_t                    rd;
  logic                   beat_valid;
  logic                   beat_ready;
  beat_t                  beat;
  logic    [RowDataW-1:0] beat_data;
  logic                   wcmd_valid;
  logic                   wcmd_ready = 1'b0;
  wcmd_t                  wcmd;
  logic                   wdata_valid;
  logic                   wdata_ready = 1'b0;
  wdata_t                 wdata;
  logic                   wresp_valid;
  wresp_t                 wresp;
  logic                   done_valid;
  logic                   done_ready = 1'b1;
  done_t                  done;

  cur_update #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .job_table_i  (job_table),
      .abort_i      (abort),
      .bwd_valid_i  (bwd_valid),
      .bwd_ready_o  (bwd_ready),
      .bwd_i        (bwd),
      .rd_valid_o   (rd_valid),
      .rd_ready_i   (rd_ready),
      .rd_o         (rd),
      .beat_valid_i (beat_valid),
      .beat_ready_o (beat_ready),
      .beat_i       (beat),
      .beat_data_i  (beat_data),
      .wcmd_valid_o (wcmd_valid),
      .wcmd_ready_i (wcmd_ready),
      .wcmd_o       (wcmd),
      .wdata_valid_o(wdata_valid),
      .wdata_ready_i(wdata_ready),
      .wdata_o      (wdata),
      .wresp_valid_i(wresp_valid),
      .wresp_i      (wresp),
      .done_valid_o (done_valid),
      .done_ready_i (done_ready),
      .done_o       (done)
  );

  // Memory of bytes and the reference image
  logic [7:0] mem[longint];
  logic [7:0] ref_mem[longint];
  longint cycle = 0;
  int errors = 0;

  // Word access to the memory (image 0) or the reference (image 1)
  function automatic logic [31:0] read32(int image, longint addr);
    logic [31:0] word;
    for (int b = 0; b < 4; b++) begin
      if (image == 0) word[8*b+:8] = mem.exists(addr + b) ? mem[addr+b] : 8'h00;
      else word[8*b+:8] = ref_mem.exists(addr + b) ? ref_mem[addr+b] : 8'h00;
    end
    return word;
  endfunction

  function automatic void write32(int image, longint addr, logic [31:0] word);
    for (int b = 0; b < 4; b++) begin
      if (image == 0) mem[addr+b] = word[8*b+:8];
      else ref_mem[addr+b] = word[8*b+:8];
    end
  endfunction

  // Binary32 operations, each rounded once
  function automatic logic [31:0] f_mul(logic [31:0] a, logic [31:0] b);
    return $shortrealtobits(shortreal'($bitstoshortreal(a) * $bitstoshortreal(b)));
  endfunction

  function automatic logic [31:0] f_add(logic [31:0] a, logic [31:0] b);
    return $shortrealtobits(shortreal'($bitstoshortreal(a) + $bitstoshortreal(b)));
  endfunction

  function automatic logic [31:0] f_div(logic [31:0] a, logic [31:0] b);
    return $shortrealtobits(shortreal'($bitstoshortreal(a) / $bitstoshortreal(b)));
  endfunction

  function automatic logic [31:0] f_sqrt(logic [31:0] a);
    return $shortrealtobits(shortreal'($sqrt($bitstoshortreal(a))));
  endfunction

  function automatic logic [31:0] f_value(int k);
    return $shortrealtobits(shortreal'(k) / 8.0);
  endfunction

  // Read port: reads return in issue order after a fixed latency
  typedef struct {
    rd_t    rd;
    longint due;
  } pending_rd_t;

  pending_rd_t reads[$];
  int          beat_index = 0;

  // Stall the ports at random
  always @(negedge clk) begin
    rd_ready    = ($urandom_range(0, 3) != 0);
    wcmd_ready  = ($urandom_range(0, 3) != 0);
    wdata_ready = ($urandom_range(0, 3) != 0);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rd_valid && rd_ready) begin
      reads.push_back('{rd: rd, due: cycle + Latency});
    end
  end

  always @(negedge clk) begin
    beat_valid = 1'b0;
    if (reads.size() != 0 && reads[0].due <= cycle) begin
      rd_t r;
      longint base;
      r = reads[0].rd;
      base = longint'(r.addr) + 64 * beat_index;
      beat_valid = 1'b1;
      beat = '0;
      beat.kind = RdRow;
      beat.row_first = r.row_first && (beat_index == 0);
      beat.row_last = r.row_last && (beat_index == int'(r.len));
      beat.offset = r.offset;
      beat.slot = r.slot;
      beat.win = r.win;
      beat.job = r.job;
      beat.bag = r.bag;
      beat.status = StatusOk;
      for (int b = 0; b < 64; b++) begin
        beat_data[8*b+:8] = mem.exists(base + b) ? mem[base+b] : 8'h00;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_valid && beat_ready) begin
      if (beat_index == int'(reads[0].rd.len)) begin
        beat_index = 0;
        void'(reads.pop_front());
      end else begin
        beat_index++;
      end
    end
  end

  // Write port: apply each write when its data is in, answer later in any order
  typedef struct {
    wresp_t resp;
    longint due;
  } pending_wr_t;

  wcmd_t       cmds[$];
  int          data_index = 0;
  pending_wr_t resps[$];


  always @(posedge clk) begin
    if (wcmd_valid && wcmd_ready) cmds.push_back(wcmd);
    if (wdata_valid && wdata_ready) begin
      wcmd_t c;
      longint first;
      longint last;
      longint line;
      if (cmds.size() == 0) begin
        $error("write data before its command");
        errors++;
      end else begin
        c = cmds[0];
        first = longint'(c.addr);
        last = first + longint'(c.bytes) - 1;
        line = (first & ~longint'(63)) + 64 * data_index;
        for (int b = 0; b < 64; b++) begin
          if (line + b >= first && line + b <= last) mem[line+b] = wdata.data[8*b+:8];
        end
        if (wdata.last) begin
          if (line + 63 < last) begin
            $error("write of %0d bytes ended early", c.bytes);
            errors++;
          end
          resps.push_back('{resp: '{tag: c.tag, err: 1'b0}, due: cycle + $urandom_range(5, 80)});
          void'(cmds.pop_front());
          data_index = 0;
        end else begin
          data_index++;
        end
      end
    end
  end

  always @(negedge clk) begin
    wresp_valid = 1'b0;
    if (resps.size() != 0) begin
      int pick;
      pick = $urandom_range(0, resps.size() - 1);
      if (resps[pick].due <= cycle) begin
        wresp_valid = 1'b1;
        wresp = resps[pick].resp;
        resps.delete(pick);
      end
    end
  end

  // Reference update of one position, in batch order
  function automatic void apply_update(int bag, longint index, logic [31:0] weight, int count);
    logic [31:0] scale;
    logic [31:0] g[];
    logic [31:0] sum;
    logic [31:0] rate;
    longint row;
    g = new[Dim];
    scale = (Pool == PoolWeighted) ? weight :
        ((Pool == PoolMean) ? f_div(32'h3F80_0000, $shortrealtobits(shortreal'(count))) :
         32'h3F80_0000);
    for (int j = 0; j < Dim; j++) begin
      g[j] = f_mul(scale, read32(1, longint'(GradBase) + bag * GradStride + 4 * j));
    end
    rate = job_table[0].desc.lr;
    if (Adagrad) begin
      logic [31:0] state;
      sum = f_mul(g[0], g[0]);
      for (int j = 1; j < Dim; j++) sum = f_add(sum, f_mul(g[j], g[j]));
      state = read32(1, longint'(StateBase) + 4 * index);
      state = f_add(state, f_mul(sum, f_div(32'h3F80_0000, $shortrealtobits(shortreal'(Dim)))));
      write32(1, longint'(StateBase) + 4 * index, state);
      rate = f_div(job_table[0].desc.lr, f_add(f_sqrt(state), job_table[0].desc.eps));
    end
    row = longint'(TableBase) + index * RowStride;
    for (int j = 0; j < Dim; j++) begin
      logic [31:0] v;
      v = read32(1, row + 4 * j);
      v = f_add(v, f_mul(rate, g[j]) ^ 32'h8000_0000);
      write32(1, row + 4 * j, v);
    end
  endfunction

  // Send one job of bags
  task automatic run_job(int bags, int max_len, int hot);
    int positions = 0;
    longint start;
    @(negedge clk);
    start = cycle;
    for (int b = 0; b < bags; b++) begin
      int len;
      len = $urandom_range(0, max_len);
      if (len == 0) begin
        bwd = '0;
        bwd.kind = BwdEmpty;
        bwd.bag = b;
        bwd.bag_last = 1'b1;
        bwd_valid = 1'b1;
        while (!bwd_ready) @(negedge clk);
        @(negedge clk);
      end
      for (int p = 0; p < len; p++) begin
        longint index;
        index = ($urandom_range(0, 99) < hot) ? 3 : $urandom_range(0, Rows - 1);
        bwd = '0;
        bwd.kind = BwdIndex;
        bwd.bag = b;
        bwd.pos = p;
        bwd.bag_last = (p == len - 1);
        bwd.count = len;
        bwd.index = index;
        bwd.weight = f_value($urandom_range(1, 16));
        apply_update(b, index, bwd.weight, len);
        positions++;
        bwd_valid = 1'b1;
        while (!bwd_ready) @(negedge clk);
        @(negedge clk);
      end
      bwd_valid = 1'b0;
    end
    bwd = '0;
    bwd.kind = BwdEnd;
    bwd.bag = bags;
    bwd.status = StatusOk;
    bwd_valid = 1'b1;
    while (!bwd_ready) @(negedge clk);
    @(negedge clk);
    bwd_valid = 1'b0;

    while (!done_valid) begin
      @(negedge clk);
      if (cycle - start > Watchdog) begin
        $error("job did not complete");
        errors++;
        return;
      end
    end
    if (done.status != StatusOk || done.bags != bags) begin
      $error("done: status %0h bags %0d, expected 0 and %0d", done.status, done.bags, bags);
      errors++;
    end
    @(negedge clk);
    $display("[job] %0d bags, %0d positions in %0d cycles", bags, positions, cycle - start);
  endtask

  // Compare the table and state images
  task automatic check_images();
    int mismatches = 0;
    foreach (ref_mem[a]) begin
      if (!mem.exists(a) || mem[a] !== ref_mem[a]) begin
        if (mismatches < 8) begin
          $error("byte at %0h is %0h, expected %0h", a, mem.exists(a) ? mem[a] : 8'hxx, ref_mem[a]);
        end
        mismatches++;
      end
    end
    errors += mismatches;
    $display("[images] %0d bytes compared, %0d differ", ref_mem.size(), mismatches);
  endtask

  initial begin
    job_table = '0;
    job_table[0].desc.table_base = TableBase;
    job_table[0].desc.row_stride = RowStride;
    job_table[0].desc.row_count = Rows;
    job_table[0].desc.dim = Dim;
    job_table[0].desc.op = OpBackward;
    job_table[0].desc.pool = Pool;
    job_table[0].desc.log2_chunk = 4;
    job_table[0].desc.adagrad = Adagrad;
    job_table[0].desc.table_bf16 = Bf16;
    job_table[0].desc.grad_base = GradBase;
    job_table[0].desc.grad_stride = GradStride;
    job_table[0].desc.lr = 32'h3E80_0000;
    job_table[0].desc.eps = 32'h3C23_D70A;
    job_table[0].desc.state_base = StateBase;

    // Fill rows, state words and gradients
    for (int r = 0; r < Rows; r++) begin
      for (int j = 0; j < Dim; j++) begin
        write32(0, longint'(TableBase) + r * RowStride + 4 * j, f_value($urandom_range(0, 64)));
      end
      write32(0, longint'(StateBase) + 4 * r, f_value($urandom_range(1, 8)));
    end
    for (int b = 0; b < 64; b++) begin
      for (int j = 0; j < Dim; j++) begin
        write32(0, longint'(GradBase) + b * GradStride + 4 * j, f_value($urandom_range(0, 16)));
      end
    end
    ref_mem = mem;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    run_job(12, 6, 30);
    run_job(40, 12, 10);
    check_images();

    if (errors == 0) $display("PASS: update unit");
    else $error("FAIL: update unit, %0d errors", errors);
    $finish;
  end

endmodule
