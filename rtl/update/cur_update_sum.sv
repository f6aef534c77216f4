// Ordered sum of squares

module cur_update_sum
  import cur_pkg::*;
  import cur_update_pkg::*;
#(
    parameter cfg_t Cfg = CfgTraining
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  job_t   [ Cfg.jobs-1:0] job_table_i,
    input  logic                   req_valid_i,
    output logic                   req_ready_o,
    input  sreq_t                  req_i,
    output logic                   res_valid_o,
    input  logic                   res_ready_i,
    output sres_t                  res_o,
    output logic                   line_valid_o,
    input  logic                   line_ready_i,
    output gline_t                 line_o,
    input  logic                   gline_valid_i,
    input  logic   [LineDataW-1:0] gline_data_i
);

  localparam int unsigned JobIdxW = (Cfg.jobs > 1) ? $clog2(Cfg.jobs) : 1;
  // Four adder lanes of four-cycle adders give sixteen interleaved chunk chains
  localparam int unsigned Lanes = 4;
  localparam int unsigned Phases = 4;
  localparam int unsigned Contexts = Lanes * Phases;
  localparam int unsigned ContextW = $clog2(Contexts);
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned PhaseW = $clog2(Phases);
  localparam int unsigned LineElems = UpdLanes;
  localparam int unsigned ElemW = $clog2(LineElems);
  localparam int unsigned CountW = ElemW + 1;
  localparam int unsigned Outstanding = 8;
  localparam int unsigned Requests = 32;
  localparam int unsigned ChunkCountW = $clog2(MaxDim / (1 << MinLog2Chunk) + 1);
  localparam int unsigned LinesW = RowLineW + 1;
  localparam int unsigned Partials = 64;
  localparam int unsigned PartialW = $clog2(Partials);
  localparam int unsigned StackDepth = 8;
  localparam int unsigned StackW = $clog2(StackDepth);
  localparam int unsigned LevelW = 3;
  localparam int unsigned Results = 8;
  localparam int unsigned MulLatency = 3;
  localparam int unsigned AddLatency = 4;
  // Cycles from an issue to the chain adder's input: line read, element select, two multiplies
  localparam int unsigned AddStage = 2 + 2 * MulLatency;
  localparam int unsigned OutStage = AddStage + AddLatency;
  localparam logic [FpW-1:0] NegZero = 32'h8000_0000;

  typedef struct packed {
    logic [HazW-1:0]        entry;
    logic [ChunkCountW-1:0] chunks;
  } order_t;

  typedef struct packed {
    logic [ContextW-1:0] context_id;
    logic                buffer;
    logic [CountW-1:0]   count;
    logic                first;
    logic                last;
    logic [PartialW-1:0] seq;
    logic [FpW-1:0]      scale;
  } fetch_t;

  // Line buffer word with its chunk facts
  typedef struct packed {
    logic                 first;
    logic                 last;
    logic [PartialW-1:0]  seq;
    logic [FpW-1:0]       scale;
    logic [LineDataW-1:0] data;
  } line_word_t;

  // Request order for the merge
  logic                    order_push;
  logic                    order_ready;
  logic                    order_valid;
  logic                    order_pop;
  order_t                  order_head;

  // Request being cut into chunks
  logic                    dispatch_busy_q;
  logic   [ GradSlotW-1:0] dispatch_slot_q;
  logic   [       FpW-1:0] dispatch_scale_q;
  logic   [      DimW-1:0] dispatch_left_q;
  logic   [    LinesW-1:0] dispatch_line_q;
  logic   [Log2ChunkW-1:0] dispatch_log2_q;
  logic   [    PartialW:0] dispatch_seq_q;
  logic   [      DimW-1:0] request_dim;
  logic   [Log2ChunkW-1:0] request_log2;
  logic                    accept;

  assign request_dim  = job_table_i[JobIdxW'(req_i.job)].desc.dim;
  assign request_log2 = job_table_i[JobIdxW'(req_i.job)].desc.log2_chunk;
  assign req_ready_o  = !dispatch_busy_q && order_ready;
  assign accept       = req_valid_i && req_ready_o;
  assign order_push   = accept;

  /* verilator lint_off PINCONNECTEMPTY */
  cur_fifo #(
      .data_t(order_t),
      .Depth (Requests)
  ) u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(order_push),
      .in_ready_o(order_ready),
      .in_data_i(
      '{entry: req_i.entry, chunks: ChunkCountW'(((request_dim - 1'b1) >> request_log2) + 1'b1)}
      ),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o(order_head),
      .count_o()
  );

  // Cut the next chunk
  logic [    DimW-1:0] chunk_elems;
  logic [  LinesW-1:0] chunk_lines;
  logic [  PartialW:0] merge_seq_q;
  logic                window_open;
  logic [Contexts-1:0] context_free;
  logic                free_found;
  logic [ContextW-1:0] free_context;
  logic                dispatch;

  always_comb begin
    chunk_elems = dispatch_left_q;
    if (dispatch_log2_q < Log2ChunkW'(DimW - 1) &&
        dispatch_left_q > (DimW'(1) << dispatch_log2_q)) begin
      chunk_elems = DimW'(1) << dispatch_log2_q;
    end
  end

  assign chunk_lines = LinesW'((chunk_elems + DimW'(LineElems - 1)) >> ElemW);
  assign window_open = (dispatch_seq_q - merge_seq_q) < (PartialW + 1)'(Partials);

  always_comb begin
    free_found   = 1'b0;
    free_context = '0;
    for (int c = Contexts - 1; c >= 0; c--) begin
      if (context_free[c]) begin
        free_found   = 1'b1;
        free_context = ContextW'(c);
      end
    end
  end

  assign dispatch = dispatch_busy_q && free_found && window_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatch_busy_q <= 1'b0;
      dispatch_seq_q  <= '0;
    end else if (accept) begin
      dispatch_busy_q <= 1'b1;
    end else if (dispatch) begin
      dispatch_busy_q <= dispatch_left_q != chunk_elems;
      dispatch_seq_q  <= dispatch_seq_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      dispatch_slot_q  <= req_i.slot;
      dispatch_scale_q <= req_i.scale;
      dispatch_left_q  <= request_dim;
      dispatch_line_q  <= '0;
      dispatch_log2_q  <= request_log2;
    end else if (dispatch) begin
      dispatch_left_q <= dispatch_left_q - chunk_elems;
      dispatch_line_q <= dispatch_line_q + chunk_lines;
    end
  end

  // Fetch side of each context
  logic [Contexts-1:0]                            fetch_busy_q;
  logic [Contexts-1:0][GradSlotW-1:0]             fetch_slot_q;
  logic [Contexts-1:0][      FpW-1:0]             fetch_scale_q;
  logic [Contexts-1:0][ PartialW-1:0]             fetch_seq_q;
  logic [Contexts-1:0][ RowLineW-1:0]             fetch_line_q;
  logic [Contexts-1:0][   LinesW-1:0]             fetch_left_q;
  logic [Contexts-1:0][     DimW-1:0]             fetch_elems_q;
  logic [Contexts-1:0]                            fetch_first_q;
  logic [Contexts-1:0]                            fetch_buffer_q;

  // Issue side of each context, with two line buffers used in turn
  logic [Contexts-1:0][          1:0]             requested_q;
  logic [Contexts-1:0][          1:0]             ready_q;
  logic [Contexts-1:0][          1:0][CountW-1:0] count_q;
  logic [Contexts-1:0]                            head_q;
  logic [Contexts-1:0][    ElemW-1:0]             elem_q;

  assign context_free = ~fetch_busy_q;


  // Request lines round robin, keeping at most eight outstanding
  logic   [Contexts-1:0] wants_line;
  logic   [ContextW-1:0] line_index;
  logic                  line_load;
  logic                  line_valid_q;
  gline_t                line_q;
  logic                  inflight_ready;
  logic                  inflight_valid;
  fetch_t                inflight_head;
  fetch_t                fetch_info;

  for (genvar c = 0; c < Contexts; c++) begin : g_wants
    assign wants_line[c] = fetch_busy_q[c] && !requested_q[c][fetch_buffer_q[c]] &&
        !ready_q[c][fetch_buffer_q[c]];
  end

  cur_rr_arb #(
      .N(Contexts)
  ) u_line_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wants_line),
      .advance_i(line_load),
      .grant_o  (),
      .index_o  (line_index)
  );

  assign line_load = (wants_line != '0) && (!line_valid_q || line_ready_i) && inflight_ready;

  assign fetch_info = '{
          context_id: line_index,
          buffer: fetch_buffer_q[line_index],
          count:
          (
          fetch_elems_q[line_index] > DimW'(LineElems)
          ) ?
          CountW'(LineElems)
          :
          CountW
          '(
          fetch_elems_q[line_index]
          ),
          first: fetch_first_q[line_index],
          last: fetch_left_q[line_index] == LinesW'(1),
          seq: fetch_seq_q[line_index],
          scale: fetch_scale_q[line_index]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= 1'b0;
    end else if (line_load) begin
      line_valid_q <= 1'b1;
    end else if (line_ready_i) begin
      line_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_load) begin
      line_q <= '{slot: fetch_slot_q[line_index], line: fetch_line_q[line_index]};
    end
  end

  assign line_valid_o = line_valid_q;
  assign line_o = line_q;

  // Track requested lines in request order
  cur_fifo #(
      .data_t(fetch_t),
      .Depth (Outstanding)
  ) u_inflight (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (line_load),
      .in_ready_o (inflight_ready),
      .in_data_i  (fetch_info),
      .out_valid_o(inflight_valid),
      .out_ready_i(gline_valid_i),
      .out_data_o (inflight_head),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Issue one element a lane a cycle, each lane serving its contexts in turn
  logic [PhaseW-1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  logic [Lanes-1:0]               issue;
  logic [Lanes-1:0]               issue_line_end;
  logic [Lanes-1:0][ContextW-1:0] issue_context;

  for (genvar l = 0; l < Lanes; l++) begin : g_issue
    logic [ContextW-1:0] c;

    assign c = {phase_q, LaneW'(l)};
    assign issue_context[l] = c;
    assign issue[l] = ready_q[c][head_q[c]];
    assign issue_line_end[l] = CountW'(elem_q[c]) == count_q[c][head_q[c]] - 1'b1;
  end

  // Update the contexts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_busy_q   <= '0;
      requested_q    <= '0;
      ready_q        <= '0;
      head_q         <= '0;
      elem_q         <= '0;
      fetch_buffer_q <= '0;
    end else begin
      if (dispatch) begin
        fetch_busy_q[free_context] <= 1'b1;
      end
      if (line_load) begin
        requested_q[line_index][fetch_buffer_q[line_index]] <= 1'b1;
        fetch_buffer_q[line_index] <= !fetch_buffer_q[line_index];
        if (fetch_left_q[line_index] == LinesW'(1)) begin
          fetch_busy_q[line_index] <= 1'b0;
        end
      end
      if (gline_valid_i) begin
        requested_q[inflight_head.context_id][inflight_head.buffer] <= 1'b0;
        ready_q[inflight_head.context_id][inflight_head.buffer] <= 1'b1;
      end
      for (int l = 0; l < Lanes; l++) begin
        if (issue[l]) begin
          if (issue_line_end[l]) begin
            ready_q[issue_context[l]][head_q[issue_context[l]]] <= 1'b0;
            head_q[issue_context[l]] <= !head_q[issue_context[l]];
            elem_q[issue_context[l]] <= '0;
          end else begin
            elem_q[issue_context[l]] <= elem_q[issue_context[l]] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dispatch) begin
      fetch_slot_q[free_context]  <= dispatch_slot_q;
      fetch_scale_q[free_context] <= dispatch_scale_q;
      fetch_seq_q[free_context]   <= dispatch_seq_q[PartialW-1:0];
      fetch_line_q[free_context]  <= dispatch_line_q[RowLineW-1:0];
      fetch_left_q[free_context]  <= chunk_lines;
      fetch_elems_q[free_context] <= chunk_elems;
      fetch_first_q[free_context] <= 1'b1;
    end
    if (line_load) begin
      fetch_line_q[line_index]  <= fetch_line_q[line_index] + 1'b1;
      fetch_left_q[line_index]  <= fetch_left_q[line_index] - 1'b1;
      fetch_elems_q[line_index] <= fetch_elems_q[line_index] - DimW'(fetch_info.count);
      fetch_first_q[line_index] <= 1'b0;
    end
    if (gline_valid_i) begin
      count_q[inflight_head.context_id][inflight_head.buffer] <= inflight_head.count;
    end
  end

  // Partial store, filled by the lanes and drained by the merge in chunk order
  logic [Partials-1:0]               partial_valid_q;
  logic [Partials-1:0][     FpW-1:0] partial_q;
  logic [   Lanes-1:0]               partial_write;
  logic [   Lanes-1:0][PartialW-1:0] partial_seq;
  logic [   Lanes-1:0][     FpW-1:0] partial_value;
  logic                              merge_push;

  // Lanes: line buffer, element select, scale, square, chain add
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    logic       [PhaseW-1:0] write_phase;
    line_word_t              word;
    line_word_t              write_word;

    assign write_word = '{
            first: inflight_head.first,
            last: inflight_head.last,
            seq: inflight_head.seq,
            scale: inflight_head.scale,
            data: gline_data_i
        };

    assign write_phase = inflight_head.context_id[ContextW-1:LaneW];

    cur_ram_1r1w #(
        .Words(Phases * 2),
        .Width($bits(line_word_t))
    ) u_lines (
        .clk_i       (clk_i),
        .write_i     (gline_valid_i && (inflight_head.context_id[LaneW-1:0] == LaneW'(l))),
        .write_addr_i({write_phase, inflight_head.buffer}),
        .wdata_i     (write_word),
        .read_i      (issue[l]),
        .read_addr_i ({phase_q, head_q[issue_context[l]]}),
        .rdata_o     (word)
    );

    // Stage tags, indexed by cycles since the issue
    logic                valid_q      [1:OutStage];
    logic [  PhaseW-1:0] phase_tag_q  [1:OutStage];
    logic                first_q      [2:OutStage];
    logic                last_q       [2:OutStage];
    logic [PartialW-1:0] seq_q        [2:OutStage];
    logic [   ElemW-1:0] select_q;
    logic                line_first_q;
    logic                line_end_q;
    logic [     FpW-1:0] element_q;
    logic [     FpW-1:0] scale_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int s = 1; s <= OutStage; s++) valid_q[s] <= 1'b0;
      end else begin
        valid_q[1] <= issue[l];
        for (int s = 2; s <= OutStage; s++) valid_q[s] <= valid_q[s-1];
      end
    end

    always_ff @(posedge clk_i) begin
      phase_tag_q[1] <= phase_q;
      select_q       <= elem_q[issue_context[l]];
      line_first_q   <= elem_q[issue_context[l]] == '0;
      line_end_q     <= issue_line_end[l];
      for (int s = 2; s <= OutStage; s++) phase_tag_q[s] <= phase_tag_q[s-1];

      element_q  <= word.data[select_q*FpW+:FpW];
      scale_q    <= word.scale;
      first_q[2] <= word.first && line_first_q;
      last_q[2]  <= word.last && line_end_q;
      seq_q[2]   <= word.seq;
      for (int s = 3; s <= OutStage; s++) begin
        first_q[s] <= first_q[s-1];
        last_q[s]  <= last_q[s-1];
        seq_q[s]   <= seq_q[s-1];
      end
    end

    // Square g = scale x G
    logic [FpW-1:0] gradient;
    logic [FpW-1:0] square;

    cur_fp_mul u_scale (
        .clk_i(clk_i),
        .en_i (1'b1),
        .a_i  (scale_q),
        .b_i  (element_q),
        .y_o  (gradient)
    );

    cur_fp_mul u_square (
        .clk_i(clk_i),
        .en_i (1'b1),
        .a_i  (gradient),
        .b_i  (gradient),
        .y_o  (square)
    );

    // Chain add. A chunk starts from -0, which adds exactly. A later element takes the
    // adder's output when its previous element left the adder this cycle, else the held partial.
    logic [Phases-1:0][FpW-1:0] held_q;
    logic [   FpW-1:0]          chain;
    logic [   FpW-1:0]          sum;
    logic                       live;

    assign live  = valid_q[OutStage] && !last_q[OutStage];
    assign chain = first_q[AddStage] ? NegZero : live ? sum : held_q[phase_tag_q[AddStage]];

    cur_fp_add u_chain (
        .clk_i(clk_i),
        .en_i (1'b1),
        .a_i  (chain),
        .b_i  (square),
        .y_o  (sum)
    );

    always_ff @(posedge clk_i) begin
      if (live) begin
        held_q[phase_tag_q[OutStage]] <= sum;
      end
    end

    assign partial_write[l] = valid_q[OutStage] && last_q[OutStage];
    assign partial_seq[l]   = seq_q[OutStage];
    assign partial_value[l] = sum;

`ifndef SYNTHESIS
    a_chain_same_context :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[AddStage] && !first_q[AddStage] && live |->
        phase_tag_q[AddStage] == phase_tag_q[OutStage]);
`endif
  end

  // Merge stack of levels, values and returned flags
  logic [          StackDepth-1:0][LevelW-1:0] level_q;
  logic [          StackDepth-1:0][   FpW-1:0] value_q;
  logic [          StackDepth-1:0]             done_q;
  logic [                StackW:0]             depth_q;
  logic [         ChunkCountW-1:0]             pushed_q;
  logic [              StackW-1:0]             top;
  logic [              StackW-1:0]             below;
  logic                                        all_pushed;
  logic                                        pair_equal;
  logic                                        pair_done;
  logic                                        combine;
  logic                                        root;
  logic                                        root_room;
  logic                                        merge_issue;
  logic [                 FpW-1:0]             merge_a;
  logic [                 FpW-1:0]             merge_b;
  logic [                 FpW-1:0]             merge_sum;

  // Merge adder tags
  logic [          AddLatency-1:0]             tag_valid_q;
  logic [          AddLatency-1:0]             tag_root_q;
  logic [          AddLatency-1:0][StackW-1:0] tag_index_q;
  logic [          AddLatency-1:0][  HazW-1:0] tag_entry_q;

  logic                                        result_ready;
  logic [   $clog2(Results+1)-1:0]             result_count;
  logic [$clog2(AddLatency+1)-1:0]             roots_in_flight;

  assign top = StackW'(depth_q - 1'b1);
  assign below = StackW'(depth_q - 2'd2);
  assign all_pushed = order_valid && (pushed_q == order_head.chunks);
  assign pair_equal = (depth_q >= 2) && (level_q[top] == level_q[below]);
  assign pair_done = done_q[top] && done_q[below];

  always_comb begin
    roots_in_flight = '0;
    for (int s = 0; s < AddLatency; s++) begin
      roots_in_flight += ($clog2(AddLatency + 1))'(tag_valid_q[s] && tag_root_q[s]);
    end
  end

  assign root_room = (32'(result_count) + 32'(roots_in_flight)) < Results;

  // Combine the top pair when their levels match or when every chunk is in, push otherwise.
  // The last add of a request carries its entry to the results, and a single chunk is
  // passed through an add of -0 so that every result comes from the same pipe.
  always_comb begin
    combine     = 1'b0;
    root        = 1'b0;
    merge_push  = 1'b0;
    merge_issue = 1'b0;
    merge_a     = value_q[below];
    merge_b     = value_q[top];
    if (pair_equal || (all_pushed && depth_q >= 2)) begin
      root    = all_pushed && (depth_q == 2);
      combine = pair_done && (!root || root_room);
    end else if (order_valid && !all_pushed) begin
      merge_push = partial_valid_q[merge_seq_q[PartialW-1:0]];
    end else if (all_pushed && depth_q == 1) begin
      root    = 1'b1;
      combine = done_q[top] && root_room;
      merge_a = NegZero;
    end
    merge_issue = combine;
  end

  assign order_pop = combine && root;

  cur_fp_add u_merge (
      .clk_i(clk_i),
      .en_i (1'b1),
      .a_i  (merge_a),
      .b_i  (merge_b),
      .y_o  (merge_sum)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[AddLatency-2:0], merge_issue};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_root_q  <= {tag_root_q[AddLatency-2:0], root};
    tag_index_q <= {tag_index_q[AddLatency-2:0], (depth_q == 1) ? top : below};
    tag_entry_q <= {tag_entry_q[AddLatency-2:0], order_head.entry};
  end

  // Stack updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_q     <= '0;
      pushed_q    <= '0;
      done_q      <= '0;
      merge_seq_q <= '0;
    end else begin
      if (tag_valid_q[AddLatency-1] && !tag_root_q[AddLatency-1]) begin
        done_q[tag_index_q[AddLatency-1]] <= 1'b1;
      end
      if (combine && root) begin
        depth_q  <= '0;
        pushed_q <= '0;
      end else if (combine) begin
        depth_q       <= depth_q - 1'b1;
        done_q[below] <= 1'b0;
      end else if (merge_push) begin
        depth_q                  <= depth_q + 1'b1;
        pushed_q                 <= pushed_q + 1'b1;
        done_q[StackW'(depth_q)] <= 1'b1;
        merge_seq_q              <= merge_seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_valid_q[AddLatency-1] && !tag_root_q[AddLatency-1]) begin
      value_q[tag_index_q[AddLatency-1]] <= merge_sum;
    end
    if (combine && !root) begin
      // A pair of equal levels rises one level, a fold keeps the left level
      level_q[below] <= level_q[below] + LevelW'(pair_equal);
    end else if (merge_push) begin
      level_q[StackW'(depth_q)] <= '0;
      value_q[StackW'(depth_q)] <= partial_q[merge_seq_q[PartialW-1:0]];
    end
  end

  // Partial store writes and merge reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_valid_q <= '0;
    end else begin
      if (merge_push) begin
        partial_valid_q[merge_seq_q[PartialW-1:0]] <= 1'b0;
      end
      for (int l = 0; l < Lanes; l++) begin
        if (partial_write[l]) partial_valid_q[partial_seq[l]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      if (partial_write[l]) partial_q[partial_seq[l]] <= partial_value[l];
    end
  end

  // Results in request order
  cur_fifo #(
      .data_t(sres_t),
      .Depth (Results)
  ) u_results (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (tag_valid_q[AddLatency-1] && tag_root_q[AddLatency-1]),
      .in_ready_o (result_ready),
      .in_data_i  ('{entry: tag_entry_q[AddLatency-1], sum: merge_sum}),
      .out_valid_o(res_valid_o),
      .out_ready_i(res_ready_i),
      .out_data_o (res_o),
      .count_o    (result_count)
  );

`ifndef SYNTHESIS
  a_dim_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> request_dim != '0);

  a_chunk_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> request_log2 >= Log2ChunkW'(MinLog2Chunk) && request_log2 <= Log2ChunkW'(MaxLog2Chunk));

  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gline_valid_i |-> inflight_valid);

  a_line_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_valid_o && !line_ready_i |=> line_valid_o && $stable(
      line_o
  ));

  a_result_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_valid_q[AddLatency-1] && tag_root_q[AddLatency-1] |-> result_ready);

  a_stack_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) depth_q <= (StackW + 1)'(StackDepth));

  a_partial_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch |-> !partial_valid_q[dispatch_seq_q[PartialW-1:0]]);

  for (genvar l = 0; l < Lanes; l++) begin : g_partial_assert
    a_partial_unique :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        partial_write[l] |-> !partial_valid_q[partial_seq[l]]);
  end
`endif

endmodule
