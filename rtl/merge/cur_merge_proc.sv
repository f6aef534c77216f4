// Merge in-order processor

module cur_merge_proc #(
    parameter cur_pkg::cfg_t Cfg = cur_pkg::CfgDefault,
    localparam int unsigned LineBits = Cfg.lanes * cur_pkg::FpW,
    localparam int unsigned Blocks = cur_pkg::merge_blocks(Cfg),
    localparam int unsigned BlkW = $clog2(Blocks)
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  cur_pkg::job_t      [         Cfg.jobs-1:0]               job_table_i,
    input  logic                                                     entry_valid_i,
    output logic                                                     entry_ready_o,
    input  cur_pkg::adm_kind_e                                       entry_kind_i,
    input  logic               [    cur_pkg::JobW-1:0]               entry_job_i,
    input  logic               [    cur_pkg::BagW-1:0]               entry_bag_i,
    input  logic               [  cur_pkg::ChunkW-1:0]               entry_chunk_i,
    input  logic               [  cur_pkg::ChunkW-1:0]               entry_chunks_i,
    input  cur_pkg::status_e                                         entry_end_status_i,
    input  logic               [                 31:0]               entry_end_pos_i,
    input  logic                                                     entry_skip_i,
    input  logic                                                     entry_empty_i,
    input  logic               [             BlkW-1:0]               entry_head_i,
    input  logic               [             BlkW-1:0]               entry_tail_i,
    input  logic               [cur_pkg::InChunkW-1:0]               entry_count_i,
    input  cur_pkg::status_e                                         entry_status_i,
    input  logic               [cur_pkg::InChunkW-1:0]               entry_error_pos_i,
    input  logic                                                     entry_zeroed_i,
    output logic               [                  3:0]               bank_req_o,
    output logic               [                  3:0]               bank_write_o,
    output logic               [                  3:0][    BlkW-1:0] bank_addr_o,
    output logic               [         LineBits-1:0]               bank_wdata_o,
    input  logic               [                  3:0][LineBits-1:0] bank_rdata_i,
    output logic                                                     walk_req_o,
    output logic               [             BlkW-1:0]               walk_addr_o,
    input  logic               [             BlkW-1:0]               walk_next_i,
    output logic                                                     splice_o,
    output logic               [             BlkW-1:0]               splice_head_o,
    output logic               [             BlkW-1:0]               splice_tail_o,
    output logic               [               BlkW:0]               splice_blocks_o,
    output logic               [                 15:0]               credit_o,
    output logic                                                     pooled_valid_o,
    input  logic                                                     pooled_ready_i,
    output cur_pkg::pooled_t                                         pooled_o,
    output logic               [         LineBits-1:0]               pooled_data_o
);

  import cur_pkg::*;

  localparam int unsigned L = Cfg.lanes;
  localparam int unsigned LaneShift = $clog2(L);
  localparam int unsigned MaxLines = MaxDim / L;
  localparam int unsigned MaxBlocks = MaxLines / MergeBlockLines;
  localparam int unsigned NumW = $clog2(MaxLines + 1);
  localparam int unsigned StepW = $clog2(MaxLines + 8);
  localparam int unsigned BlkIdxW = (MaxBlocks > 1) ? $clog2(MaxBlocks) : 1;
  localparam int unsigned Depth = MergeStackDepth;
  localparam int unsigned SpW = $clog2(Depth + 1);
  localparam int unsigned LevelW = 5;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned JobIdxW = (Cfg.jobs > 1) ? $clog2(Cfg.jobs) : 1;

  // A combine reads left line s at step s, right line s at s+1, and writes the sum at s+7
  localparam int unsigned WriteStep = 7;
  localparam int unsigned ForwardStep = 5;

  typedef enum logic [2:0] {
    StIdle,
    StEntry,
    StMerge,
    StWalk,
    StRun,
    StRead,
    StDiscard,
    StToken
  } state_e;

  typedef struct packed {
    pooled_t             info;
    logic [LineBits-1:0] data;
  } out_t;

  // Sum line on its way to the bank
  typedef struct packed {
    logic [NumW-1:0] line;
    logic [BlkW-1:0] block;
    logic [BlkW-1:0] head;
  } write_t;

  state_e                             state_q;

  // Entry at the head of the window
  adm_kind_e                          kind_q;
  logic      [              JobW-1:0] job_q;
  logic      [              BagW-1:0] bag_q;
  logic                               last_chunk_q;
  status_e                            end_status_q;
  logic      [                  31:0] end_pos_q;
  logic      [              NumW-1:0] lines_q;
  logic      [                BlkW:0] blocks_q;
  logic                               max_q;

  logic                               skip_q;
  status_e                            chunk_status_q;
  logic      [            ChunkW-1:0] chunk_q;
  logic      [          InChunkW-1:0] chunk_error_pos_q;
  logic      [                   3:0] log2_chunk_q;

  // Job state
  logic                               discard_q;
  logic                               error_set_q;
  status_e                            error_status_q;
  logic      [              BagW-1:0] error_bag_q;
  logic      [                  31:0] error_pos_q;
  logic      [              BagW-1:0] bags_q;
  logic                               job_zeroed_q;

  // Bag state and the stack of partials
  logic      [              LenW-1:0] bag_count_q;
  logic                               bag_zeroed_q;
  logic      [               SpW-1:0] sp_q;
  logic      [            LevelW-1:0] stack_level_q     [    Depth];
  logic                               stack_empty_q     [    Depth];
  logic      [              BlkW-1:0] stack_head_q      [    Depth];
  logic      [              BlkW-1:0] stack_tail_q      [    Depth];

  // Carried partial, the right operand of every combine
  logic      [            LevelW-1:0] carry_level_q;
  logic                               carry_empty_q;
  logic      [              BlkW-1:0] carry_head_q;
  logic      [              BlkW-1:0] carry_tail_q;

  // Operand block lists
  logic      [              BlkW-1:0] left_block_q      [MaxBlocks];
  logic      [              BlkW-1:0] right_block_q     [MaxBlocks];
  logic      [              BlkW-1:0] right_tail_q;
  logic      [            LevelW-1:0] result_level_q;
  logic                               releasing_q;
  logic                               walk_right_q;
  logic                               walk_pending_q;
  logic      [             BlkIdxW:0] walk_index_q;
  logic      [             StepW-1:0] step_q;
  logic                               fresh_q;
  logic                               splice_due_q;
  logic      [              BlkW-1:0] splice_head_q;
  logic      [              BlkW-1:0] splice_tail_q;
  logic      [                BlkW:0] splice_blocks_q;

  // Lane arithmetic
  logic      [          LineBits-1:0] hold_q;
  logic      [          LineBits-1:0] left_q;
  logic      [          LineBits-1:0] right_q;
  logic      [          LineBits-1:0] sum;

  // Output queue
  logic                               out_push;
  out_t                               out_entry;
  logic                               out_ready;
  out_t                               out_head;
  logic      [$clog2(OutDepth+1)-1:0] out_count;
  logic                               issue_q;
  logic                               issue_zero_q;
  logic      [             LineW-1:0] issue_line_q;
  logic                               out_room;

  logic                               top_valid;
  logic      [               SpW-1:0] top;
  logic                               top_pops;
  logic                               entry_fire;
  logic                               chunk_bad;
  logic      [              NumW-1:0] entry_lines;

  assign top_valid = (sp_q != '0);
  assign top = sp_q - 1'b1;

  // Read the top entry behind a range guard, so no index passes the end of the stack
  logic [LevelW-1:0] top_level;
  logic              top_empty;
  logic [  BlkW-1:0] top_head;
  logic [  BlkW-1:0] top_tail;

  assign top_level = (top < SpW'(Depth)) ? stack_level_q[top] : '0;
  assign top_empty = (top < SpW'(Depth)) ? stack_empty_q[top] : 1'b1;
  assign top_head = (top < SpW'(Depth)) ? stack_head_q[top] : '0;
  assign top_tail = (top < SpW'(Depth)) ? stack_tail_q[top] : '0;
  assign top_pops = top_valid && (last_chunk_q || (top_level == carry_level_q));
  assign chunk_bad = entry_skip_i || (entry_status_i != StatusOk);
  assign entry_lines = NumW'((32'(job_table_i[JobIdxW'(entry_job_i)].desc.dim) + L - 1) >> LaneShift);

  // Sum lines in flight, index i writing i cycles from now
  logic   write_valid_q[WriteStep];
  write_t write_q      [WriteStep];
  logic   write_busy;

  always_comb begin
    write_busy = 1'b0;
    for (int unsigned i = 0; i < WriteStep; i++) begin
      write_busy = write_busy || write_valid_q[i];
    end
  end

  // Combine start: wait for pending sums of either operand and for free banks.
  // The right operand is forwarded from the adders when it is the sum started exactly
  // ForwardStep cycles earlier, because its lines then leave the adders as they are needed.
  logic [     2:0] start_age_q;
  logic [BlkW-1:0] start_head_q;
  logic            forward;
  logic            run_hazard;
  logic            run_go;
  logic            read_a_active;

  assign forward = (start_age_q == 3'(ForwardStep)) && (right_block_q[0] == start_head_q);

  always_comb begin
    run_hazard = 1'b0;
    for (int unsigned i = 0; i < WriteStep; i++) begin
      if (write_valid_q[i]) begin
        if (write_q[i].head == left_block_q[0] && 32'(write_q[i].line) <= i) run_hazard = 1'b1;
        if (!forward && write_q[i].head == right_block_q[0] && 32'(write_q[i].line) < i) begin
          run_hazard = 1'b1;
        end
        if (i < 32'(lines_q) && write_q[i].line[1:0] == 2'(i)) run_hazard = 1'b1;
        if (!forward && i >= 1 && i <= 32'(lines_q) && write_q[i].line[1:0] == 2'(i - 1)) begin
          run_hazard = 1'b1;
        end
      end
    end
  end

  assign run_go = (state_q == StRun) && ((step_q != '0) || !run_hazard);
  assign read_a_active = run_go;

  // Take the next entry while idle, while pushing the carry, or on the last read step of a
  // combine of two or more lines whose sum will be pushed. The last case takes only a good
  // chunk with a partial, because the freed right operand holds the credit output next cycle.
  logic              merge_push;
  logic              run_last;
  logic              run_push;
  logic              read_done;
  logic              fast_chunk;
  logic [LevelW-1:0] push_level;

  assign run_last = run_go && (step_q == StepW'(lines_q) - 1'b1);
  assign run_push = (state_q == StRun) && (step_q != '0) && (step_q == StepW'(lines_q) - 1'b1) &&
      !last_chunk_q && !(top_valid && (top_level == result_level_q));
  assign merge_push = ((state_q == StMerge) && !top_pops && !last_chunk_q) || run_push;
  assign read_done = (state_q == StRead) && (step_q == StepW'(lines_q));
  assign entry_ready_o = (state_q == StIdle) || (merge_push && !run_push) || read_done ||
      (run_push && fast_chunk && !entry_empty_i);
  assign push_level = (state_q == StRun) ? result_level_q : carry_level_q;
  assign entry_fire = entry_valid_i && entry_ready_o;
  assign fast_chunk = (entry_kind_i == AdmChunk) && !chunk_bad && !discard_q;

  // A one-block chunk that pairs with the partial below it starts its combine at once
  logic              next_valid;
  logic [LevelW-1:0] next_level;
  logic              next_empty;
  logic [  BlkW-1:0] next_head;
  logic [  BlkW-1:0] next_tail;
  logic              entry_last;
  logic              direct_run;

  assign next_valid = merge_push || top_valid;
  assign next_level = merge_push ? push_level : top_level;
  assign next_empty = merge_push ? (carry_empty_q && !run_push) : top_empty;
  assign next_head = merge_push ? carry_head_q : top_head;
  assign next_tail = merge_push ? carry_tail_q : top_tail;
  assign entry_last = (entry_chunk_i == entry_chunks_i - 1'b1);
  assign direct_run = fast_chunk && !entry_empty_i && next_valid && !next_empty &&
      (entry_last || (next_level == '0)) && !read_done &&
      (job_table_i[JobIdxW'(entry_job_i)].desc.dim <= DimW'(MergeBlockLines * L));

  // Right operand read one cycle behind the left
  logic            read_b_q;
  logic            forward_b_q;
  logic [     1:0] bank_b_q;
  logic [BlkW-1:0] addr_b_q;
  logic            forward_d_q;
  logic [     1:0] bank_d_q;
  logic [     2:0] max_d_q;
  logic            run_forward_q;
  logic            run_forward;

  assign run_forward = (step_q == '0) ? forward : run_forward_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_b_q    <= 1'b0;
      start_age_q <= '1;
      for (int unsigned i = 0; i < WriteStep; i++) begin
        write_valid_q[i] <= 1'b0;
      end
    end else begin
      read_b_q <= read_a_active;
      if (read_a_active && (step_q == '0)) begin
        start_age_q <= 3'd1;
      end else if (start_age_q != '1) begin
        start_age_q <= start_age_q + 1'b1;
      end
      for (int unsigned i = 0; i + 1 < WriteStep; i++) begin
        write_valid_q[i] <= write_valid_q[i+1];
      end
      write_valid_q[WriteStep-1] <= read_a_active;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_a_active && (step_q == '0)) begin
      start_head_q  <= left_block_q[0];
      run_forward_q <= forward;
    end
    forward_b_q <= read_a_active && run_forward;
    bank_b_q    <= step_q[1:0];
    addr_b_q    <= right_block_q[step_q[BlkIdxW+1:2]];
    forward_d_q <= forward_b_q;
    bank_d_q    <= bank_b_q;
    max_d_q     <= {max_d_q[1:0], max_q};
    for (int unsigned i = 0; i + 1 < WriteStep; i++) begin
      write_q[i].line  <= write_q[i+1].line;
      write_q[i].block <= write_q[i+1].block;
      write_q[i].head  <= write_q[i+1].head;
    end
    write_q[WriteStep-1].line  <= NumW'(step_q);
    write_q[WriteStep-1].block <= left_block_q[step_q[BlkIdxW+1:2]];
    write_q[WriteStep-1].head  <= left_block_q[0];
  end

  // Release reads hold one line in flight behind the output queue, and wait for the sum line
  logic read_issue;
  logic zero_issue;
  logic read_hazard;

  always_comb begin
    read_hazard = write_valid_q[0] && (write_q[0].line[1:0] == step_q[1:0]);
    for (int unsigned i = 0; i < WriteStep; i++) begin
      if (write_valid_q[i] && write_q[i].head == left_block_q[0] &&
          StepW'(write_q[i].line) == step_q) begin
        read_hazard = 1'b1;
      end
    end
  end

  assign out_room = (32'(out_count) + 32'(issue_q)) < OutDepth;
  assign read_issue = (state_q == StRead) && !carry_empty_q &&
      (StepW'(step_q) < StepW'(lines_q)) && out_room && !read_hazard;
  assign zero_issue = (state_q == StRead) && carry_empty_q &&
      (StepW'(step_q) < StepW'(lines_q)) && out_room;

  // Bank accesses
  logic read_b_active;
  logic write_active;

  assign read_b_active = read_b_q && !forward_b_q;
  assign write_active  = write_valid_q[0];

  always_comb begin
    bank_req_o   = '0;
    bank_write_o = '0;
    bank_addr_o  = '0;
    if (read_a_active) begin
      bank_req_o[step_q[1:0]]  = 1'b1;
      bank_addr_o[step_q[1:0]] = left_block_q[step_q[BlkIdxW+1:2]];
    end
    if (read_b_active) begin
      bank_req_o[bank_b_q]  = 1'b1;
      bank_addr_o[bank_b_q] = addr_b_q;
    end
    if (write_active) begin
      bank_req_o[write_q[0].line[1:0]]   = 1'b1;
      bank_write_o[write_q[0].line[1:0]] = 1'b1;
      bank_addr_o[write_q[0].line[1:0]]  = write_q[0].block;
    end
    if (read_issue) begin
      bank_req_o[step_q[1:0]]  = 1'b1;
      bank_addr_o[step_q[1:0]] = left_block_q[step_q[BlkIdxW+1:2]];
    end
  end

  assign bank_wdata_o = sum;

  // Operand staging into the lane adders, with the carried sum forwarded from their output
  always_ff @(posedge clk_i) begin
    hold_q  <= bank_rdata_i[bank_b_q];
    left_q  <= hold_q;
    right_q <= forward_d_q ? sum : bank_rdata_i[bank_d_q];
  end

  cur_fp_lanes #(
      .Lanes(L)
  ) u_lanes (
      .clk_i(clk_i),
      .en_i (1'b1),
      .max_i(max_d_q[2]),
      .a_i  (left_q),
      .b_i  (right_q),
      .y_o  (sum)
  );

  // List walk for the left operand, then the right
  logic walk_last;
  logic walk_first;

  assign walk_first = (state_q == StWalk) && !walk_pending_q;
  assign walk_last  = (32'(walk_index_q) + 2) >= 32'(blocks_q);

  always_comb begin
    walk_req_o  = 1'b0;
    walk_addr_o = walk_right_q ? right_block_q[0] : left_block_q[0];
    if (walk_first) begin
      walk_req_o = (blocks_q > (BlkW + 1)'(1));
    end else if ((state_q == StWalk) && !walk_last) begin
      walk_req_o  = 1'b1;
      walk_addr_o = walk_next_i;
    end
  end

  // Frees and credits
  always_comb begin
    splice_o        = 1'b0;
    splice_head_o   = carry_head_q;
    splice_tail_o   = carry_tail_q;
    splice_blocks_o = blocks_q;
    credit_o        = '0;
    unique case (state_q)
      StEntry: begin
        if (kind_q == AdmChunk) begin
          splice_o = !skip_q && !carry_empty_q;
          credit_o = 16'(blocks_q);
        end
      end
      StMerge: begin
        if (fresh_q && carry_empty_q) begin
          credit_o = 16'(blocks_q);
        end
      end
      StDiscard: begin
        if (top_valid && !write_busy) begin
          splice_o      = !top_empty;
          splice_head_o = top_head;
          splice_tail_o = top_tail;
          credit_o      = top_empty ? '0 : 16'(blocks_q);
        end
      end
      StRead: begin
        if (read_done && !carry_empty_q) begin
          splice_o = 1'b1;
          credit_o = 16'(blocks_q);
        end
      end
      default: ;
    endcase

    // Right operand of the combine that read its last line a cycle ago
    if (splice_due_q) begin
      splice_o        = 1'b1;
      splice_head_o   = splice_head_q;
      splice_tail_o   = splice_tail_q;
      splice_blocks_o = splice_blocks_q;
      credit_o        = 16'(splice_blocks_q);
    end
  end

  // Entry latch
  always_ff @(posedge clk_i) begin
    if (entry_fire) begin
      kind_q            <= entry_kind_i;
      job_q             <= entry_job_i;
      bag_q             <= entry_bag_i;
      chunk_q           <= entry_chunk_i;
      last_chunk_q      <= (entry_chunk_i == entry_chunks_i - 1'b1);
      end_status_q      <= entry_end_status_i;
      end_pos_q         <= entry_end_pos_i;
      skip_q            <= entry_skip_i;
      chunk_status_q    <= entry_status_i;
      chunk_error_pos_q <= entry_error_pos_i;
      lines_q           <= entry_lines;
      blocks_q          <= (BlkW + 1)'((32'(entry_lines) + 3) >> 2);
      max_q             <= (job_table_i[JobIdxW'(entry_job_i)].desc.pool == PoolMax);
      log2_chunk_q      <= job_table_i[JobIdxW'(entry_job_i)].desc.log2_chunk;
    end
  end

  // Sequencer
  logic [31:0] chunk_error_pos;

  assign chunk_error_pos = (32'(chunk_q) << log2_chunk_q) + 32'(chunk_error_pos_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      sp_q           <= '0;
      discard_q      <= 1'b0;
      error_set_q    <= 1'b0;
      error_status_q <= StatusOk;
      error_bag_q    <= '0;
      error_pos_q    <= '0;
      bags_q         <= '0;
      job_zeroed_q   <= 1'b0;
      bag_count_q    <= '0;
      bag_zeroed_q   <= 1'b0;
      releasing_q    <= 1'b0;
      walk_right_q   <= 1'b0;
      walk_pending_q <= 1'b0;
      walk_index_q   <= '0;
      step_q         <= '0;
      issue_q        <= 1'b0;
      carry_empty_q  <= 1'b1;
      fresh_q        <= 1'b0;
      splice_due_q   <= 1'b0;
    end else begin
      issue_q      <= read_issue || zero_issue;
      fresh_q      <= 1'b0;
      splice_due_q <= 1'b0;
      unique case (state_q)
        StIdle: ;

        StEntry: begin
          step_q <= '0;
          if (kind_q == AdmChunk) begin
            // Keep the first error met in window order
            if (!error_set_q && !skip_q && chunk_status_q != StatusOk) begin
              error_set_q    <= 1'b1;
              error_status_q <= chunk_status_q;
              error_bag_q    <= bag_q;
              error_pos_q    <= chunk_error_pos;
            end
            discard_q <= 1'b1;
            state_q   <= discard_q ? StIdle : StDiscard;
          end else if (kind_q == AdmEmpty) begin
            state_q <= discard_q ? StIdle : StRead;
          end else begin
            state_q <= StDiscard;
          end
        end

        StMerge: begin
          step_q <= '0;
          if (top_pops) begin
            sp_q           <= top;
            result_level_q <= top_level + 1'b1;
            if (top_empty) begin
              carry_level_q <= top_level + 1'b1;
            end else if (carry_empty_q) begin
              carry_level_q <= top_level + 1'b1;
              carry_empty_q <= 1'b0;
              carry_head_q  <= top_head;
              carry_tail_q  <= top_tail;
            end else begin
              left_block_q[0]  <= top_head;
              right_block_q[0] <= carry_head_q;
              right_tail_q     <= carry_tail_q;
              carry_head_q     <= top_head;
              carry_tail_q     <= top_tail;
              releasing_q      <= 1'b0;
              walk_right_q     <= 1'b0;
              walk_pending_q   <= 1'b0;
              walk_index_q     <= '0;
              state_q          <= (blocks_q > (BlkW + 1)'(1)) ? StWalk : StRun;
            end
          end else if (last_chunk_q) begin
            left_block_q[0] <= carry_head_q;
            releasing_q     <= 1'b1;
            walk_right_q    <= 1'b0;
            walk_pending_q  <= 1'b0;
            walk_index_q    <= '0;
            state_q         <= (carry_empty_q || blocks_q == (BlkW + 1)'(1)) ? StRead : StWalk;
          end else begin
            stack_level_q[sp_q] <= carry_level_q;
            stack_empty_q[sp_q] <= carry_empty_q;
            stack_head_q[sp_q]  <= carry_head_q;
            stack_tail_q[sp_q]  <= carry_tail_q;
            sp_q                <= sp_q + 1'b1;
            state_q             <= StIdle;
          end
        end

        StWalk: begin
          if (walk_pending_q) begin
            walk_index_q <= walk_index_q + 1'b1;
            if (walk_right_q) begin
              right_block_q[walk_index_q[BlkIdxW-1:0]+1'b1] <= walk_next_i;
            end else begin
              left_block_q[walk_index_q[BlkIdxW-1:0]+1'b1] <= walk_next_i;
            end
          end
          if (walk_first && walk_req_o) begin
            walk_pending_q <= 1'b1;
          end else if (walk_first || walk_last) begin
            // This list is complete
            walk_pending_q <= 1'b0;
            walk_index_q   <= '0;
            if (!walk_right_q && !releasing_q) begin
              walk_right_q <= 1'b1;
            end else begin
              state_q <= releasing_q ? StRead : StRun;
            end
          end
        end

        StRun: begin
          if (run_go) begin
            step_q <= step_q + 1'b1;
          end
          if (run_last) begin
            carry_level_q <= result_level_q;
            splice_due_q  <= 1'b1;
            step_q        <= '0;
            state_q       <= StMerge;
          end
          if (run_push) begin
            stack_level_q[sp_q] <= result_level_q;
            stack_empty_q[sp_q] <= 1'b0;
            stack_head_q[sp_q]  <= carry_head_q;
            stack_tail_q[sp_q]  <= carry_tail_q;
            sp_q                <= sp_q + 1'b1;
            state_q             <= StIdle;
          end
        end

        StRead: begin
          if (read_issue || zero_issue) begin
            step_q <= step_q + 1'b1;
          end
          if (read_done) begin
            bags_q       <= bags_q + 1'b1;
            job_zeroed_q <= job_zeroed_q || bag_zeroed_q;
            bag_count_q  <= '0;
            bag_zeroed_q <= 1'b0;
            step_q       <= '0;
            state_q      <= StIdle;
          end
        end

        StDiscard: begin
          if (write_busy) begin
            // Free no partial while its sum lines are still being written
          end else if (top_valid) begin
            sp_q <= top;
          end else begin
            bag_count_q  <= '0;
            bag_zeroed_q <= 1'b0;
            state_q      <= (kind_q == AdmEnd) ? StToken : StIdle;
          end
        end

        StToken: begin
          if (out_room) begin
            discard_q    <= 1'b0;
            error_set_q  <= 1'b0;
            bags_q       <= '0;
            job_zeroed_q <= 1'b0;
            state_q      <= StIdle;
          end
        end

        default: state_q <= StIdle;
      endcase

      // Next entry, straight to the stack when it is a good chunk
      if (entry_fire) begin
        carry_level_q <= '0;
        carry_empty_q <= entry_empty_i || entry_skip_i || entry_kind_i != AdmChunk;
        carry_head_q  <= entry_head_i;
        carry_tail_q  <= entry_tail_i;
        step_q        <= '0;
        if (direct_run) begin
          bag_count_q      <= bag_count_q + LenW'(entry_count_i);
          bag_zeroed_q     <= bag_zeroed_q || entry_zeroed_i;
          sp_q             <= merge_push ? sp_q : top;
          result_level_q   <= next_level + 1'b1;
          carry_empty_q    <= 1'b0;
          carry_head_q     <= next_head;
          carry_tail_q     <= next_tail;
          left_block_q[0]  <= next_head;
          right_block_q[0] <= entry_head_i;
          right_tail_q     <= entry_tail_i;
          state_q          <= StRun;
        end else if (fast_chunk) begin
          bag_count_q  <= (read_done ? '0 : bag_count_q) + LenW'(entry_count_i);
          bag_zeroed_q <= (!read_done && bag_zeroed_q) || entry_zeroed_i;
          fresh_q      <= 1'b1;
          state_q      <= StMerge;
        end else begin
          state_q <= StEntry;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_last) begin
      splice_head_q   <= right_block_q[0];
      splice_tail_q   <= right_tail_q;
      splice_blocks_q <= blocks_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_issue || zero_issue) begin
      issue_zero_q <= zero_issue;
      issue_line_q <= LineW'(step_q);
    end
  end

  // Pooled lines and job end tokens
  status_e            final_status;
  logic    [BagW-1:0] final_bag;
  logic    [    31:0] final_pos;

  always_comb begin
    final_status = end_status_q;
    final_bag    = (end_status_q == StatusOk) ? '0 : bag_q;
    final_pos    = (end_status_q == StatusOk) ? '0 : end_pos_q;
    if (error_set_q) begin
      final_status = error_status_q;
      final_bag    = error_bag_q;
      final_pos    = error_pos_q;
    end
  end

  always_comb begin
    out_entry = '0;
    out_entry.info.job = job_q;
    out_entry.info.bag = bag_q;
    if (issue_q) begin
      out_entry.info.line   = issue_line_q;
      out_entry.info.last   = (32'(issue_line_q) + 1 == 32'(lines_q));
      out_entry.info.zeroed = bag_zeroed_q;
      out_entry.info.count  = bag_count_q;
      out_entry.info.status = StatusOk;
      out_entry.data        = issue_zero_q ? '0 : bank_rdata_i[issue_line_q[1:0]];
    end else begin
      out_entry.info.job_end   = 1'b1;
      out_entry.info.zeroed    = job_zeroed_q;
      out_entry.info.status    = final_status;
      out_entry.info.error_bag = final_bag;
      out_entry.info.error_pos = final_pos;
      out_entry.info.bags      = bags_q;
    end
  end

  assign out_push = issue_q || ((state_q == StToken) && out_room);

  // Keep the output buffer in flops although it passes 4,096 bits at 32 lanes, because post
  // takes its head in the same cycle and four words would waste most of the smallest macro
  cur_fifo #(
      .data_t(out_t),
      .Depth (OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_entry),
      .out_valid_o(pooled_valid_o),
      .out_ready_i(pooled_ready_i),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign pooled_o      = out_head.info;
  assign pooled_data_o = out_head.data;

`ifndef SYNTHESIS
  function automatic logic stack_ordered();
    for (int unsigned i = 1; i < Depth; i++) begin
      if (i < 32'(sp_q) && stack_level_q[i] >= stack_level_q[i-1]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Stack depth and strictly falling levels
  a_stack_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sp_q <= SpW'(Depth));
  a_stack_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StMerge && !top_pops && !last_chunk_q |-> sp_q < SpW'(Depth));
  a_stack_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stack_ordered());

  // Bags of a job leave in sequence, and a token only after its bags
  a_bag_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_q && issue_line_q == '0 |-> bag_q == bags_q);
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_ready);

  // A combine never claims one bank twice
  a_bank_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!read_a_active || !read_b_active || step_q[1:0] != bank_b_q)
      && (!write_active || !read_a_active || write_q[0].line[1:0] != step_q[1:0])
      && (!write_active || !read_b_active || write_q[0].line[1:0] != bank_b_q)
      && (!read_issue || !write_active || write_q[0].line[1:0] != step_q[1:0])
      && (!read_issue || (!read_a_active && !read_b_active)));

  // A forwarded line is the sum being written, and a freed partial has no sum line left
  a_forward_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) forward_d_q |-> write_valid_q[0]);
  function automatic logic written_later(logic [BlkW-1:0] head);
    for (int unsigned i = 2; i < WriteStep; i++) begin
      if (write_valid_q[i] && write_q[i].head == head) return 1'b1;
    end
    return 1'b0;
  endfunction

  a_splice_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) splice_o |-> !written_later(
      splice_head_o
  ));
  a_splice_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      splice_due_q |-> !(state_q inside {StEntry, StDiscard, StRead}) && !(fresh_q && carry_empty_q));

  // Entries are taken one at a time
  a_entry_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_i && !entry_ready_o |=> entry_valid_i && $stable(
      entry_kind_i
  ));
  a_pooled_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pooled_valid_o && !pooled_ready_i |=> pooled_valid_o && $stable(
      pooled_o
  ));
`endif

endmodule
