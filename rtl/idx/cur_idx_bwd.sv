// Backward index stream

module cur_idx_bwd #(
    parameter cur_pkg::cfg_t Cfg = cur_pkg::CfgTraining
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  cur_pkg::job_t    [Cfg.jobs-1:0] job_table_i,
    input  logic                            bag_valid_i,
    output logic                            bag_ready_o,
    input  cur_pkg::bag_t                   bag_i,
    output logic             [         1:0] ar_valid_o,
    input  logic             [         1:0] ar_ready_i,
    output cur_pkg::idx_ax_t [         1:0] ar_o,
    output logic             [         1:0] busy_o,
    input  logic             [         1:0] r_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  cur_pkg::idx_r_t                 r_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                            bwd_valid_o,
    input  logic                            bwd_ready_i,
    output cur_pkg::bwd_t                   bwd_o
);

  import cur_pkg::*;

  localparam int unsigned Streams = 2;
  localparam int unsigned DataBeats = 128;
  localparam int unsigned DataAddrW = $clog2(DataBeats);
  localparam int unsigned OutBeats = 4;
  localparam int unsigned MaxBurst = 16;
  localparam int unsigned CreditW = $clog2(DataBeats + 1);
  localparam int unsigned BytesW = LenW + 3;
  localparam int unsigned OffsetW = PosW + 3;
  localparam int unsigned HalfW = AddrW / 2;
  localparam int unsigned IssueDepth = 4;
  localparam int unsigned PassDepth = 64;
  localparam int unsigned OutDepth = 4;
  localparam logic [2:0] Size16 = 3'd4;

  typedef enum logic [1:0] {
    PassCount = 2'd0,
    PassEmit  = 2'd1,
    PassEmpty = 2'd2,
    PassEnd   = 2'd3
  } pass_e;

  // One walk over a bag's positions, or an entry without reads. An END entry carries its status in
  // the low bits of len, which keeps the pass FIFO at 64 bits a word.
  typedef struct packed {
    pass_e           kind;
    logic [JobW-1:0] job;
    logic [BagW-1:0] bag;
    logic [1:0]      start;  // low bits of the first position
    logic [LenW-1:0] len;
  } pass_t;

  // One buffered read beat
  typedef struct packed {
    logic                err;
    logic [IdxDataW-1:0] data;
  } data_beat_t;

  // Byte range of one stream's reads for a pass
  typedef struct packed {
    logic [AddrW-1:0]  addr;
    logic [BytesW-1:0] bytes;
  } span_t;

  // One position on its way to the output
  typedef struct packed {
    pass_e             kind;
    logic [JobW-1:0]   job;
    logic [BagW-1:0]   bag;
    logic [LenW-1:0]   pos;
    logic              first;
    logic              last;
    status_e           status;
    logic [IndexW-1:0] index;
    logic              err;
    logic [FpW-1:0]    weight;
    logic [2:0]        counted;  // counting pass: positions of the step that are not padding
  } token_t;

  // Select a job's descriptor without indexing past the table
  function automatic desc_t job_desc(job_t [Cfg.jobs-1:0] jobs, logic [JobW-1:0] job);
    desc_t desc;
    desc = '0;
    for (int j = 0; j < Cfg.jobs; j++) begin
      if (job == JobW'(j)) desc = jobs[j].desc;
    end
    return desc;
  endfunction

  // Expand each bag into its passes
  logic                split_q;
  logic                advance;
  // Only the fields that shape the passes of a bag are read
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t               bag_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  pass_t               g0_pass;
  logic                g0_count;
  logic                g0_weights;
  logic                g0_index64;
  logic                g0_last_pass;
  logic  [OffsetW-1:0] g0_index_offset;
  logic  [OffsetW-1:0] g0_weight_offset;

  assign bag_desc = job_desc(job_table_i, bag_i.job);

  always_comb begin
    g0_pass       = '0;
    g0_pass.job   = bag_i.job;
    g0_pass.bag   = bag_i.bag;
    g0_pass.start = bag_i.start[1:0];
    g0_pass.len   = bag_i.last ? LenW'(bag_i.status) : bag_i.len;
    g0_count      = !bag_i.last && (bag_i.len != '0) && (bag_desc.pool == PoolMean) && !split_q;
    if (bag_i.last) begin
      g0_pass.kind = PassEnd;
    end else if (bag_i.len == '0) begin
      g0_pass.kind = PassEmpty;
    end else if (g0_count) begin
      g0_pass.kind = PassCount;
    end else begin
      g0_pass.kind = PassEmit;
    end
    g0_last_pass = !g0_count;
    g0_index64   = bag_desc.index64;
    g0_weights   = bag_desc.weights_en && (g0_pass.kind == PassEmit);
  end

  assign g0_index_offset  = g0_index64 ? {bag_i.start, 3'b000} : {1'b0, bag_i.start, 2'b00};
  assign g0_weight_offset = {1'b0, bag_i.start, 2'b00};
  assign bag_ready_o      = advance && g0_last_pass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_q <= 1'b0;
    end else if (advance && bag_valid_i) begin
      split_q <= g0_count;
    end
  end

  // Add the low address halves
  logic                                   g1_valid_q;
  pass_t                                  g1_pass_q;
  logic                                   g1_weights_q;
  logic                                   g1_index64_q;
  logic  [Streams-1:0][          HalfW:0] g1_low_q;
  logic  [Streams-1:0][        HalfW-1:0] g1_base_high_q;
  logic  [Streams-1:0][OffsetW-HalfW-1:0] g1_offset_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g1_valid_q <= 1'b0;
    end else if (advance) begin
      g1_valid_q <= bag_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && bag_valid_i) begin
      g1_pass_q <= g0_pass;
      g1_weights_q <= g0_weights;
      g1_index64_q <= g0_index64;
      g1_low_q[0] <= {1'b0, bag_desc.indices_addr[HalfW-1:0]} + {1'b0, g0_index_offset[HalfW-1:0]};
      g1_low_q[1] <= {1'b0, bag_desc.weights_addr[HalfW-1:0]} + {1'b0, g0_weight_offset[HalfW-1:0]};
      g1_base_high_q[0] <= bag_desc.indices_addr[AddrW-1:HalfW];
      g1_base_high_q[1] <= bag_desc.weights_addr[AddrW-1:HalfW];
      g1_offset_high_q[0] <= g0_index_offset[OffsetW-1:HalfW];
      g1_offset_high_q[1] <= g0_weight_offset[OffsetW-1:HalfW];
    end
  end

  // Add the high halves
  logic                g2_valid_q;
  pass_t               g2_pass_q;
  logic                g2_weights_q;
  span_t [Streams-1:0] g2_span_q;
  logic                g2_reads;
  logic                g2_push;
  logic                pass_ready;
  logic  [Streams-1:0] span_ready;
  logic  [Streams-1:0] span_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g2_valid_q <= 1'b0;
    end else if (advance) begin
      g2_valid_q <= g1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && g1_valid_q) begin
      g2_pass_q    <= g1_pass_q;
      g2_weights_q <= g1_weights_q;
      for (int s = 0; s < Streams; s++) begin
        g2_span_q[s].addr <= {
          g1_base_high_q[s] + HalfW'(g1_offset_high_q[s]) + HalfW'(g1_low_q[s][HalfW]),
          g1_low_q[s][HalfW-1:0]
        };
      end
      g2_span_q[0].bytes <= g1_index64_q ? {g1_pass_q.len, 3'b000} : {1'b0, g1_pass_q.len, 2'b00};
      g2_span_q[1].bytes <= {1'b0, g1_pass_q.len, 2'b00};
    end
  end

  // Queue the pass for the consumer and its spans for the issuers
  assign g2_reads = (g2_pass_q.kind == PassCount) || (g2_pass_q.kind == PassEmit);
  assign g2_push = g2_valid_q && pass_ready && (!g2_reads || span_ready[0])
      && (!g2_weights_q || span_ready[1]);
  assign span_push[0] = g2_push && g2_reads;
  assign span_push[1] = g2_push && g2_weights_q;
  assign advance = !g2_valid_q || g2_push;

  logic  pass_valid;
  logic  pass_pop;
  pass_t pass;

  cur_fifo #(
      .data_t(pass_t),
      .Depth (PassDepth)
  ) u_passes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (g2_push),
      .in_ready_o (pass_ready),
      .in_data_i  (g2_pass_q),
      .out_valid_o(pass_valid),
      .out_ready_i(pass_pop),
      .out_data_o (pass),
      // The walk needs no fill count of the pass queue
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Issue bursts and buffer read data, one issuer per stream
  logic [Streams-1:0]               data_valid;
  logic [Streams-1:0][IdxDataW-1:0] data;
  logic [Streams-1:0]               data_err;
  logic [Streams-1:0]               beat_pop;

  for (genvar s = 0; s < Streams; s++) begin : g_stream
    logic                  span_valid;
    logic                  span_load;
    span_t                 span;
    logic                  active_q;
    logic    [  AddrW-1:0] addr_q;
    logic    [ BytesW-1:0] left_q;
    logic    [CreditW-1:0] credit_q;
    logic    [CreditW-1:0] open_q;
    logic                  ar_valid_q;
    idx_ax_t               ar_q;
    logic                  issue;

    cur_fifo #(
        .data_t(span_t),
        .Depth (IssueDepth)
    ) u_spans (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (span_push[s]),
        .in_ready_o (span_ready[s]),
        .in_data_i  (g2_span_q[s]),
        .out_valid_o(span_valid),
        .out_ready_i(span_load),
        .out_data_o (span),
        // The issuer needs no fill count of its span queue
        /* verilator lint_off PINCONNECTEMPTY */
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    // Size the next burst: at most 16 beats, never across 4 KB
    logic [       3:0] head_offset;
    logic [       8:0] beats_to_page;
    logic [  BytesW:0] bytes_needed;
    logic [       4:0] beats;
    logic [       8:0] span_bytes;
    logic [BytesW-1:0] covered;
    logic              last_burst;

    always_comb begin
      head_offset   = addr_q[3:0];
      beats_to_page = 9'd256 - {1'b0, addr_q[11:4]};
      bytes_needed  = (BytesW + 1)'(head_offset) + (BytesW + 1)'(left_q);
      if (bytes_needed > (BytesW + 1)'(MaxBurst * 16)) begin
        beats = 5'(MaxBurst);
      end else begin
        beats = 5'((9'(bytes_needed) + 9'd15) >> 4);
      end
      if (9'(beats) > beats_to_page) beats = 5'(beats_to_page);
      span_bytes = {beats, 4'b0000} - 9'(head_offset);
      covered    = (BytesW'(span_bytes) > left_q) ? left_q : BytesW'(span_bytes);
      last_burst = (covered == left_q);
    end

    assign issue = active_q && (credit_q >= CreditW'(beats)) && (!ar_valid_q || ar_ready_i[s]);
    assign span_load = span_valid && (!active_q || (issue && last_burst));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q   <= 1'b0;
        ar_valid_q <= 1'b0;
        credit_q   <= CreditW'(DataBeats);
        open_q     <= '0;
      end else begin
        if (span_load) begin
          active_q <= 1'b1;
        end else if (issue && last_burst) begin
          active_q <= 1'b0;
        end
        if (issue) begin
          ar_valid_q <= 1'b1;
        end else if (ar_ready_i[s]) begin
          ar_valid_q <= 1'b0;
        end
        credit_q <= credit_q - (issue ? CreditW'(beats) : '0) + CreditW'(beat_pop[s]);
        open_q   <= open_q + CreditW'(issue) - CreditW'(r_valid_i[s] && r_i.last);
      end
    end

    always_ff @(posedge clk_i) begin
      if (span_load) begin
        addr_q <= span.addr;
        left_q <= span.bytes;
      end else if (issue) begin
        addr_q <= {addr_q[AddrW-1:4] + (AddrW - 4)'(beats), 4'b0000};
        left_q <= left_q - covered;
      end
      if (issue) begin
        ar_q.id    <= (s == 0) ? IdxIdIndices : IdxIdWeights;
        ar_q.addr  <= {addr_q[AddrW-1:4], 4'b0000};
        ar_q.len   <= 8'(beats - 1'b1);
        ar_q.size  <= Size16;
        ar_q.burst <= AxiBurstIncr;
        ar_q.cache <= 4'b0011;
        ar_q.prot  <= 3'b000;
      end
    end

    assign ar_valid_o[s] = ar_valid_q;
    assign ar_o[s]       = ar_q;
    assign busy_o[s]     = (open_q != '0);

    // Buffer read data in a RAM, and the error bits in flops beside it
    logic [         DataAddrW-1:0] write_ptr_q;
    logic [         DataAddrW-1:0] read_ptr_q;
    logic [           DataAddrW:0] stored_q;
    logic [         DataBeats-1:0] err_q;
    logic                          read_err_q;
    logic                          ram_read;
    logic                          read_pending_q;
    logic [          IdxDataW-1:0] ram_rdata;
    logic [$clog2(OutBeats+1)-1:0] out_count;
    logic                          out_room;

    assign ram_read = (stored_q != '0) && ((3'(out_count) + 3'(read_pending_q)) < 3'(OutBeats));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q    <= '0;
        read_ptr_q     <= '0;
        stored_q       <= '0;
        read_pending_q <= 1'b0;
      end else begin
        if (r_valid_i[s]) write_ptr_q <= write_ptr_q + 1'b1;
        if (ram_read) read_ptr_q <= read_ptr_q + 1'b1;
        stored_q       <= stored_q + (DataAddrW + 1)'(r_valid_i[s]) - (DataAddrW + 1)'(ram_read);
        read_pending_q <= ram_read;
      end
    end

    always_ff @(posedge clk_i) begin
      if (r_valid_i[s]) err_q[write_ptr_q] <= r_i.resp[1];
      if (ram_read) read_err_q <= err_q[read_ptr_q];
    end

    cur_ram_1r1w #(
        .Words(DataBeats),
        .Width(IdxDataW)
    ) u_data (
        .clk_i       (clk_i),
        .write_i     (r_valid_i[s]),
        .write_addr_i(write_ptr_q),
        .wdata_i     (r_i.data),
        .read_i      (ram_read),
        .read_addr_i (read_ptr_q),
        .rdata_o     (ram_rdata)
    );

    // Hold a few beats in flops, so the walk can take one every cycle
    cur_fifo #(
        .data_t(data_beat_t),
        .Depth (OutBeats)
    ) u_out_beats (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (read_pending_q),
        .in_ready_o (out_room),
        .in_data_i  ({read_err_q, ram_rdata}),
        .out_valid_o(data_valid[s]),
        .out_ready_i(beat_pop[s]),
        .out_data_o ({data_err[s], data[s]}),
        .count_o    (out_count)
    );

`ifndef SYNTHESIS
    a_data_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        r_valid_i[s] |-> stored_q < (DataAddrW + 1)'(DataBeats));

    a_out_beat_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_pending_q |-> out_room);

    a_credit_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditW'(DataBeats));

    a_response_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i[s] |-> open_q != '0);

    a_burst_in_page :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue |-> (12'(addr_q[11:4]) + 12'(beats)) <= 12'd256);

    // Keep the previous request in flops. Verilator 5.052 resolves $stable of a signal declared in
    // a generate-for block to the copy in the first block.
    logic    ar_held_q;
    idx_ax_t ar_prev_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ar_held_q <= 1'b0;
        ar_prev_q <= '0;
      end else begin
        ar_held_q <= ar_valid_q && !ar_ready_i[s];
        ar_prev_q <= ar_q;
      end
    end

    a_ar_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ar_held_q |-> ar_valid_q && (ar_q == ar_prev_q));
`endif
  end

  // Walk the passes one position a cycle, or one beat a cycle when counting
  logic                            in_pass_q;
  logic   [                   1:0] index_lane_q;
  logic   [                   1:0] weight_lane_q;
  logic   [              LenW-1:0] pos_q;
  logic   [              LenW-1:0] left_q;
  // The walk reads only the lane, weight and padding fields
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                           pass_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            pass_reads;
  logic                            pass_weights;
  logic   [                   1:0] index_lane;
  logic   [                   1:0] weight_lane;
  logic   [              LenW-1:0] left;
  logic                            last_position;
  logic   [                   2:0] beat_left;
  logic   [                   2:0] take;
  logic   [                   3:0] take_mask;
  logic   [                   3:0] padding;
  logic   [                   1:0] index_last_lane;
  logic                            room;
  logic                            step;
  logic   [$clog2(OutDepth+1)-1:0] out_count;
  logic                            s1_valid_q;
  token_t                          s1_q;
  token_t                          token;

  assign pass_desc = job_desc(job_table_i, pass.job);
  assign pass_reads = (pass.kind == PassCount) || (pass.kind == PassEmit);
  assign pass_weights = (pass.kind == PassEmit) && pass_desc.weights_en;
  assign left = in_pass_q ? left_q : pass.len;
  assign index_last_lane = pass_desc.index64 ? 2'd1 : 2'd3;
  assign beat_left = 3'(index_last_lane - index_lane) + 3'd1;

  // Take one position, or every position of the pass left in the index beat
  always_comb begin
    if (pass.kind != PassCount) begin
      take = 3'd1;
    end else if (left < LenW'(beat_left)) begin
      take = 3'(left);
    end else begin
      take = beat_left;
    end
    last_position = !pass_reads || (left == LenW'(take));
    for (int l = 0; l < 4; l++) begin
      take_mask[l] = (3'(l) >= 3'(index_lane)) && (3'(l) < 3'(index_lane) + take);
    end
  end
  assign room = (3'(out_count) + 3'(s1_valid_q)) < 3'(OutDepth);

  // Find each stream's first lane from the low bits of the first position
  always_comb begin
    if (in_pass_q) begin
      index_lane  = index_lane_q;
      weight_lane = weight_lane_q;
    end else begin
      if (pass_desc.index64) begin
        index_lane = {1'b0, pass_desc.indices_addr[3] ^ pass.start[0]};
      end else begin
        index_lane = pass_desc.indices_addr[3:2] + pass.start;
      end
      weight_lane = pass_desc.weights_addr[3:2] + pass.start;
    end
  end

  assign step = pass_valid && room && (!pass_reads || data_valid[0])
      && (!pass_weights || data_valid[1]);
  assign pass_pop = step && last_position;
  assign beat_pop[0] = step && pass_reads && ((index_lane == index_last_lane) || last_position
      || (pass.kind == PassCount));
  assign beat_pop[1] = step && pass_weights && ((weight_lane == 2'd3) || last_position);

  always_comb begin
    token        = '0;
    token.kind   = pass.kind;
    token.job    = pass.job;
    token.bag    = pass.bag;
    token.pos    = in_pass_q ? pos_q : '0;
    token.first  = !in_pass_q;
    token.last   = last_position;
    token.status = status_e'(pass.len[7:0]);
    if (pass_desc.index64) begin
      token.index = data[0][index_lane[0]*64+:64];
    end else begin
      token.index = {32'b0, data[0][index_lane*32+:32]};
    end
    token.err = pass_reads && data_err[0];
    for (int l = 0; l < 4; l++) begin
      if (pass_desc.index64) begin
        padding[l] = (l < 2) && (data[0][l*64+:64] == pass_desc.pad_index);
      end else begin
        padding[l] = (64'(data[0][l*32+:32]) == pass_desc.pad_index);
      end
    end
    padding = (pass_desc.pad_en && !data_err[0]) ? padding : '0;
    token.counted = 3'($countones(take_mask & ~padding));
    if (pass_weights) begin
      token.weight = data[1][weight_lane*32+:32];
      token.err    = token.err || data_err[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pass_q  <= 1'b0;
      s1_valid_q <= 1'b0;
    end else begin
      if (step) begin
        in_pass_q <= !last_position;
      end
      s1_valid_q <= step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      index_lane_q  <= beat_pop[0] ? 2'd0 : index_lane + 1'b1;
      weight_lane_q <= beat_pop[1] ? 2'd0 : weight_lane + 1'b1;
      pos_q         <= token.pos + LenW'(take);
      left_q        <= left - LenW'(take);
      s1_q          <= token;
    end
  end

  // Count the bag's positions that are not padding, and note the first failed one
  // Only the pooling mode is read at the counting stage
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t            s1_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             s1_mean;
  logic  [LenW-1:0] count_q;
  logic  [LenW-1:0] count_next;
  logic  [LenW-1:0] bag_count_q;
  logic             count_err_q;
  logic  [LenW-1:0] count_err_pos_q;
  logic             count_err;
  logic             out_push;
  logic             out_ready;
  bwd_t             out_entry;

  assign s1_desc = job_desc(job_table_i, s1_q.job);
  assign s1_mean = s1_desc.pool == PoolMean;
  assign count_next = (s1_q.first ? '0 : count_q) + LenW'(s1_q.counted);
  assign count_err = count_err_q && (count_err_pos_q == s1_q.pos) && s1_mean;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_err_q <= 1'b0;
    end else if (s1_valid_q && (s1_q.kind == PassCount)) begin
      if (s1_q.first) begin
        count_err_q <= s1_q.err;
      end else if (s1_q.err) begin
        count_err_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q && (s1_q.kind == PassCount)) begin
      count_q <= count_next;
      if (s1_q.last) bag_count_q <= count_next;
      if (s1_q.err && (s1_q.first || !count_err_q)) count_err_pos_q <= s1_q.pos;
    end
  end

  // Form the output entry
  always_comb begin
    out_entry          = '0;
    out_entry.job      = s1_q.job;
    out_entry.bag      = s1_q.bag;
    out_entry.pos      = 32'(s1_q.pos);
    out_entry.bag_last = s1_q.last;
    out_entry.status   = StatusOk;
    unique case (s1_q.kind)
      PassEmit: begin
        out_entry.kind   = BwdIndex;
        out_entry.count  = s1_mean ? bag_count_q : '0;
        out_entry.err    = s1_q.err || count_err;
        out_entry.index  = s1_q.index;
        out_entry.weight = s1_q.weight;
      end
      PassEmpty: begin
        out_entry.kind = BwdEmpty;
      end
      default: begin
        out_entry.kind   = BwdEnd;
        out_entry.status = s1_q.status;
      end
    endcase
  end

  assign out_push = s1_valid_q && (s1_q.kind != PassCount);

  cur_fifo #(
      .data_t(bwd_t),
      .Depth (OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_entry),
      .out_valid_o(bwd_valid_o),
      .out_ready_i(bwd_ready_i),
      .out_data_o (bwd_o),
      .count_o    (out_count)
  );

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_ready);

  a_bag_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bag_valid_i && !bag_ready_o |=> bag_valid_i && $stable(
      bag_i
  ));

  a_bwd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bwd_valid_o && !bwd_ready_i |=> bwd_valid_o && $stable(
      bwd_o
  ));

  a_bag_backward :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bag_valid_i |-> bag_desc.op == OpBackward);
`endif

endmodule
