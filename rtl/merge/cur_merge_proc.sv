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

  // Cycle of a combine step at which each access of line s happens
  localparam int unsigned ReadBStep = 1;
  localparam int unsigned HoldStep = 1;
  localparam int unsigned OperandStep = 2;
  localparam int unsigned WriteStep = 7;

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
  logic                               chunk_bad_q;
  status_e                            chunk_status_q;
  logic      [            ChunkW-1:0] chunk_q;
  logic      [          InChunkW-1:0] chunk_count_q;
  logic      [          InChunkW-1:0] chunk_error_pos_q;
  logic                               chunk_zeroed_q;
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

  assign entry_ready_o = (state_q == StIdle);
  assign entry_fire = entry_valid_i && entry_ready_o;
  assign top_valid = (sp_q != '0);
  assign top = sp_q - 1'b1;
  assign top_pops = top_valid && (last_chunk_q || (stack_level_q[top] == carry_level_q));
  assign chunk_bad = entry_skip_i || (entry_status_i != StatusOk);
  assign entry_lines = NumW'((32'(job_table_i[entry_job_i].desc.dim) + L - 1) >> LaneShift);

  // Combine steps: read left line s at step s, right line s at s+1, write the sum at s+7
  logic [StepW-1:0] read_b_line;
  logic [      1:0] hold_line;
  logic [      1:0] operand_line;
  logic [StepW-1:0] write_line;
  logic             read_a_active;
  logic             read_b_active;
  logic             write_active;

  assign read_b_line = step_q - StepW'(ReadBStep);
  assign hold_line = step_q[1:0] - 2'(HoldStep);
  assign operand_line = step_q[1:0] - 2'(OperandStep);
  assign write_line = step_q - StepW'(WriteStep);
  assign read_a_active = (state_q == StRun) && (step_q < StepW'(lines_q));
  assign read_b_active = (state_q == StRun) && (step_q >= StepW'(ReadBStep)) &&
      (read_b_line < StepW'(lines_q));
  assign write_active = (state_q == StRun) && (step_q >= StepW'(WriteStep)) &&
      (write_line < StepW'(lines_q));

  // Release reads hold one line in flight behind the output queue
  logic read_issue;
  logic zero_issue;

  assign out_room = (32'(out_count) + 32'(issue_q)) < OutDepth;
  assign read_issue = (state_q == StRead) && !carry_empty_q &&
      (StepW'(step_q) < StepW'(lines_q)) && out_room;
  assign zero_issue = (state_q == StRead) && carry_empty_q &&
      (StepW'(step_q) < StepW'(lines_q)) && out_room;

  // Bank accesses
  always_comb begin
    bank_req_o   = '0;
    bank_write_o = '0;
    bank_addr_o  = '0;
    if (read_a_active) begin
      bank_req_o[step_q[1:0]]  = 1'b1;
      bank_addr_o[step_q[1:0]] = left_block_q[step_q[BlkIdxW+1:2]];
    end
    if (read_b_active) begin
      bank_req_o[read_b_line[1:0]]  = 1'b1;
      bank_addr_o[read_b_line[1:0]] = right_block_q[read_b_line[BlkIdxW+1:2]];
    end
    if (write_active) begin
      bank_req_o[write_line[1:0]]   = 1'b1;
      bank_write_o[write_line[1:0]] = 1'b1;
      bank_addr_o[write_line[1:0]]  = left_block_q[write_line[BlkIdxW+1:2]];
    end
    if (read_issue) begin
      bank_req_o[step_q[1:0]]  = 1'b1;
      bank_addr_o[step_q[1:0]] = left_block_q[step_q[BlkIdxW+1:2]];
    end
  end

  assign bank_wdata_o = sum;

  // Operand staging into the lane adders
  always_ff @(posedge clk_i) begin
    if (state_q == StRun) begin
      hold_q  <= bank_rdata_i[hold_line];
      left_q  <= hold_q;
      right_q <= bank_rdata_i[operand_line];
    end
  end

  cur_fp_lanes #(
      .Lanes(L)
  ) u_lanes (
      .clk_i(clk_i),
      .en_i (1'b1),
      .max_i(max_q),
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
        if (kind_q == AdmChunk && (discard_q || chunk_bad_q)) begin
          splice_o = !skip_q && !carry_empty_q;
          credit_o = 16'(blocks_q);
        end else if (kind_q == AdmChunk && carry_empty_q) begin
          credit_o = 16'(blocks_q);
        end
      end
      StDiscard: begin
        if (top_valid) begin
          splice_o      = !stack_empty_q[top];
          splice_head_o = stack_head_q[top];
          splice_tail_o = stack_tail_q[top];
          credit_o      = stack_empty_q[top] ? '0 : 16'(blocks_q);
        end
      end
      StRun: begin
        if (step_q == StepW'(lines_q) + StepW'(WriteStep - 1)) begin
          splice_o      = 1'b1;
          splice_head_o = right_block_q[0];
          splice_tail_o = right_tail_q;
          credit_o      = 16'(blocks_q);
        end
      end
      StRead: begin
        if ((step_q == StepW'(lines_q)) && !issue_q && !carry_empty_q) begin
          splice_o = 1'b1;
          credit_o = 16'(blocks_q);
        end
      end
      default: ;
    endcase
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
      chunk_bad_q       <= chunk_bad;
      chunk_status_q    <= entry_status_i;
      chunk_count_q     <= entry_count_i;
      chunk_error_pos_q <= entry_error_pos_i;
      chunk_zeroed_q    <= entry_zeroed_i;
      lines_q           <= entry_lines;
      blocks_q          <= (BlkW + 1)'((32'(entry_lines) + 3) >> 2);
      max_q             <= (job_table_i[entry_job_i].desc.pool == PoolMax);
      log2_chunk_q      <= job_table_i[entry_job_i].desc.log2_chunk;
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
    end else begin
      issue_q <= read_issue || zero_issue;
      unique case (state_q)
        StIdle: begin
          if (entry_fire) begin
            state_q       <= StEntry;
            carry_level_q <= '0;
            carry_empty_q <= entry_empty_i || entry_skip_i || entry_kind_i != AdmChunk;
            carry_head_q  <= entry_head_i;
            carry_tail_q  <= entry_tail_i;
          end
        end

        StEntry: begin
          step_q <= '0;
          if (kind_q == AdmChunk && (chunk_bad_q || discard_q)) begin
            // Keep the first error met in window order
            if (!error_set_q && !skip_q && chunk_status_q != StatusOk) begin
              error_set_q    <= 1'b1;
              error_status_q <= chunk_status_q;
              error_bag_q    <= bag_q;
              error_pos_q    <= chunk_error_pos;
            end
            discard_q <= 1'b1;
            state_q   <= discard_q ? StIdle : StDiscard;
          end else if (kind_q == AdmChunk) begin
            bag_count_q  <= bag_count_q + LenW'(chunk_count_q);
            bag_zeroed_q <= bag_zeroed_q || chunk_zeroed_q;
            state_q      <= StMerge;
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
            result_level_q <= stack_level_q[top] + 1'b1;
            if (stack_empty_q[top]) begin
              carry_level_q <= stack_level_q[top] + 1'b1;
            end else if (carry_empty_q) begin
              carry_level_q <= stack_level_q[top] + 1'b1;
              carry_empty_q <= 1'b0;
              carry_head_q  <= stack_head_q[top];
              carry_tail_q  <= stack_tail_q[top];
            end else begin
              left_block_q[0]  <= stack_head_q[top];
              right_block_q[0] <= carry_head_q;
              right_tail_q     <= carry_tail_q;
              carry_head_q     <= stack_head_q[top];
              carry_tail_q     <= stack_tail_q[top];
              releasing_q      <= 1'b0;
              walk_right_q     <= 1'b0;
              walk_pending_q   <= 1'b0;
              walk_index_q     <= '0;
              state_q          <= StWalk;
            end
          end else if (last_chunk_q) begin
            left_block_q[0] <= carry_head_q;
            releasing_q     <= 1'b1;
            walk_right_q    <= 1'b0;
            walk_pending_q  <= 1'b0;
            walk_index_q    <= '0;
            state_q         <= carry_empty_q ? StRead : StWalk;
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
          step_q <= step_q + 1'b1;
          if (step_q == StepW'(lines_q) + StepW'(WriteStep - 1)) begin
            carry_level_q <= result_level_q;
            step_q        <= '0;
            state_q       <= StMerge;
          end
        end

        StRead: begin
          if (read_issue || zero_issue) begin
            step_q <= step_q + 1'b1;
          end
          if ((step_q == StepW'(lines_q)) && !issue_q) begin
            bags_q       <= bags_q + 1'b1;
            job_zeroed_q <= job_zeroed_q || bag_zeroed_q;
            bag_count_q  <= '0;
            bag_zeroed_q <= 1'b0;
            step_q       <= '0;
            state_q      <= StIdle;
          end
        end

        StDiscard: begin
          if (top_valid) begin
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
      state_q == StRun |-> (!read_a_active || !read_b_active || step_q[1:0] != read_b_line[1:0])
      && (!write_active || !read_a_active || write_line[1:0] != step_q[1:0])
      && (!write_active || !read_b_active || write_line[1:0] != read_b_line[1:0]));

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
