// Merge ordering properties

// The checker watches every port of its unit and uses only some of them, and its file is
// named for the proof rather than the module.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off DECLFILENAME */
module cur_merge_order_props #(
    parameter cur_pkg::cfg_t Cfg = cur_pkg::CfgDefault,
    parameter int unsigned DrainBound = 2 * cur_pkg::MaxDim / (4 * Cfg.lanes) + Cfg.reducers + 24,
    parameter int unsigned MaxFormalDim = 40,
    parameter int unsigned MaxFormalChunks = 4,
    parameter int unsigned InstDepth = 64,
    parameter int unsigned ActiveReducers = Cfg.reducers,
    parameter bit Wrap = 1'b0,
    parameter bit Narrow = 1'b0
) (
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input cur_pkg::job_t    [     Cfg.jobs-1:0]                   job_table_i,
    input logic                                                   adm_valid_i,
    input logic                                                   adm_ready_o,
    input cur_pkg::adm_t                                          adm_i,
    input logic                                                   skip_valid_i,
    input logic                                                   skip_ready_o,
    input logic             [cur_pkg::WinW-1:0]                   skip_win_i,
    input logic             [ Cfg.reducers-1:0]                   drain_valid_i,
    input logic             [ Cfg.reducers-1:0]                   drain_ready_o,
    input cur_pkg::drain_t  [ Cfg.reducers-1:0]                   drain_i,
    input logic             [ Cfg.reducers-1:0][Cfg.lanes*32-1:0] drain_data_i,
    input logic                                                   win_free_o,
    input logic             [             15:0]                   blocks_freed_o,
    input logic                                                   pooled_valid_o,
    input logic                                                   pooled_ready_i,
    input cur_pkg::pooled_t                                       pooled_o,
    input logic             [ Cfg.lanes*32-1:0]                   pooled_data_o
);

  import cur_pkg::*;

  localparam int unsigned J = Cfg.jobs;
  localparam int unsigned R = Cfg.reducers;
  localparam int unsigned Window = Cfg.window;
  localparam int unsigned Blocks = merge_blocks(Cfg);
  localparam int unsigned LaneShift = $clog2(Cfg.lanes);
  localparam int unsigned InstW = $clog2(InstDepth);
  localparam int unsigned WaitW = $clog2(DrainBound + 1);

  // Lines and merge blocks of one partial of a job
  function automatic logic [LineW:0] lines_of(logic [JobW-1:0] job);
    return (LineW + 1)'((32'(job_table_i[job].desc.dim) + Cfg.lanes - 1) >> LaneShift);
  endfunction

  function automatic logic [31:0] blocks_of(logic [JobW-1:0] job);
    return (32'(lines_of(job)) + MergeBlockLines - 1) >> 2;
  endfunction

  // Handshakes seen at the ports
  logic            adm_fire;
  logic            pooled_fire;
  logic            token_fire;
  logic            line_fire;
  logic [   R-1:0] drain_fire;
  logic [JobW-1:0] adm_job;
  logic [JobW-1:0] out_job;

  assign adm_fire    = adm_valid_i && adm_ready_o;
  assign pooled_fire = pooled_valid_o && pooled_ready_i;
  assign token_fire  = pooled_fire && pooled_o.job_end;
  assign line_fire   = pooled_fire && !pooled_o.job_end;
  assign drain_fire  = drain_valid_i & drain_ready_o;
  assign adm_job     = adm_i.job;
  assign out_job     = pooled_o.job;

  // Credit ledgers
  logic [31:0] adm_total_q;
  logic [31:0] win_freed_q;
  logic [31:0] blocks_taken_q;
  logic [31:0] blocks_returned_q;
  logic [31:0] adm_blocks;

  assign adm_blocks = (adm_fire && adm_i.kind == AdmChunk) ? blocks_of(adm_job) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_total_q       <= '0;
      win_freed_q       <= '0;
      blocks_taken_q    <= '0;
      blocks_returned_q <= '0;
    end else begin
      adm_total_q       <= adm_total_q + 32'(adm_fire);
      win_freed_q       <= win_freed_q + 32'(win_free_o);
      blocks_taken_q    <= blocks_taken_q + adm_blocks;
      blocks_returned_q <= blocks_returned_q + 32'(blocks_freed_o);
    end
  end

  // Job instances in admission order: a job opens with its first entry and closes with its END
  logic             adm_open_q;
  logic [InstW-1:0] inst_open_q;
  logic [InstW-1:0] inst_head_q;
  logic [InstW-1:0] inst_tail_q;
  logic [  InstW:0] inst_count_q;
  logic [InstW-1:0] adm_inst;
  logic             adm_opens;

  assign adm_opens = adm_fire && !adm_open_q;
  assign adm_inst  = adm_open_q ? inst_open_q : inst_tail_q;

  function automatic logic [InstW-1:0] next_inst(logic [InstW-1:0] index);
    return (32'(index) == InstDepth - 1) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_open_q   <= 1'b0;
      inst_open_q  <= '0;
      inst_head_q  <= '0;
      inst_tail_q  <= '0;
      inst_count_q <= '0;
    end else begin
      if (adm_fire) begin
        adm_open_q <= (adm_i.kind != AdmEnd);
      end
      if (adm_opens) begin
        inst_open_q <= inst_tail_q;
        inst_tail_q <= next_inst(inst_tail_q);
      end
      if (token_fire) begin
        inst_head_q <= next_inst(inst_head_q);
      end
      inst_count_q <= inst_count_q + (InstW + 1)'(adm_opens) - (InstW + 1)'(token_fire);
    end
  end

  // Window entries as admitted, and whether a reducer started or finished each
  adm_kind_e              entry_kind_q    [Window];
  logic      [ InstW-1:0] entry_inst_q    [Window];
  logic      [  JobW-1:0] entry_job_q     [Window];
  logic      [  BagW-1:0] entry_bag_q     [Window];
  logic      [ChunkW-1:0] entry_chunk_q   [Window];
  logic      [Window-1:0] entry_live_q;
  logic      [Window-1:0] entry_started_q;
  logic      [Window-1:0] entry_done_q;

  // Drains per reducer: the entry and line in progress
  logic      [     R-1:0] drain_busy_q;
  logic      [  WinW-1:0] drain_win_q     [     R];
  logic      [ LineW-1:0] drain_line_q    [     R];
  logic      [     R-1:0] drain_start;
  logic      [     R-1:0] drain_end;

  for (genvar r = 0; r < R; r++) begin : g_drain_track
    assign drain_start[r] = drain_valid_i[r] && !drain_busy_q[r];
    assign drain_end[r]   = drain_fire[r] && drain_i[r].last;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drain_busy_q[r] <= 1'b0;
        drain_line_q[r] <= '0;
        drain_win_q[r]  <= '0;
      end else begin
        if (drain_start[r]) begin
          drain_win_q[r] <= drain_i[r].win;
        end
        if (drain_end[r]) begin
          drain_busy_q[r] <= 1'b0;
          drain_line_q[r] <= '0;
        end else begin
          if (drain_start[r]) begin
            drain_busy_q[r] <= 1'b1;
          end
          if (drain_fire[r]) begin
            drain_line_q[r] <= drain_line_q[r] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (adm_fire) begin
      entry_kind_q[adm_i.win]  <= adm_i.kind;
      entry_inst_q[adm_i.win]  <= adm_inst;
      entry_job_q[adm_i.win]   <= adm_i.job;
      entry_bag_q[adm_i.win]   <= adm_i.bag;
      entry_chunk_q[adm_i.win] <= adm_i.chunk;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_live_q    <= '0;
      entry_started_q <= '0;
      entry_done_q    <= '0;
    end else begin
      for (int unsigned r = 0; r < R; r++) begin
        if (drain_start[r]) begin
          entry_started_q[drain_i[r].win] <= 1'b1;
        end
        if (drain_end[r]) begin
          entry_done_q[drain_i[r].win] <= 1'b1;
        end
      end
      if (skip_valid_i) begin
        entry_done_q[skip_win_i] <= 1'b1;
      end
      if (adm_fire) begin
        entry_live_q[adm_i.win]    <= 1'b1;
        entry_started_q[adm_i.win] <= 1'b0;
        entry_done_q[adm_i.win]    <= 1'b0;
      end
    end
  end

  // Per instance: bags admitted whole, bags released, first bad chunk and first error
  logic    [  JobW-1:0] inst_job_q  [InstDepth];
  logic    [  BagW-1:0] complete_q  [InstDepth];
  logic    [  BagW-1:0] released_q  [InstDepth];
  logic                 bad_found_q [InstDepth];
  logic    [  BagW-1:0] bad_bag_q   [InstDepth];
  logic                 err_found_q [InstDepth];
  logic    [  BagW-1:0] err_bag_q   [InstDepth];
  logic    [ChunkW-1:0] err_chunk_q [InstDepth];
  status_e              err_status_q[InstDepth];
  logic    [      31:0] err_pos_q   [InstDepth];
  status_e              end_status_q[InstDepth];
  logic    [  BagW-1:0] end_bag_q   [InstDepth];
  logic    [      31:0] end_pos_q   [InstDepth];
  logic    [      31:0] end_blocks_q[InstDepth];
  logic    [      31:0] end_adm_q   [InstDepth];
  logic    [ LineW-1:0] out_line_q;

  // Chunks drained with an error, and skipped chunks
  logic    [     R-1:0] drain_bad;
  logic    [ InstW-1:0] drain_inst  [        R];
  logic    [  BagW-1:0] drain_bag   [        R];
  logic    [ChunkW-1:0] drain_chunk [        R];
  logic    [ InstW-1:0] skip_inst;
  logic    [  BagW-1:0] skip_bag;

  for (genvar r = 0; r < R; r++) begin : g_bad
    assign drain_bad[r]   = drain_end[r] && (drain_i[r].status != StatusOk);
    assign drain_inst[r]  = entry_inst_q[drain_i[r].win];
    assign drain_bag[r]   = entry_bag_q[drain_i[r].win];
    assign drain_chunk[r] = entry_chunk_q[drain_i[r].win];
  end

  assign skip_inst = entry_inst_q[skip_win_i];
  assign skip_bag  = entry_bag_q[skip_win_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_line_q <= '0;
      for (int unsigned i = 0; i < InstDepth; i++) begin
        bad_found_q[i] <= 1'b0;
        err_found_q[i] <= 1'b0;
        complete_q[i]  <= '0;
        released_q[i]  <= '0;
      end
    end else begin
      // Open the instance, count bags admitted whole and note its END
      if (adm_fire) begin
        if (adm_opens) begin
          inst_job_q[adm_inst]  <= adm_job;
          released_q[adm_inst]  <= '0;
          bad_found_q[adm_inst] <= 1'b0;
          err_found_q[adm_inst] <= 1'b0;
        end
        if (adm_i.kind == AdmEmpty ||
            (adm_i.kind == AdmChunk && adm_i.chunk == adm_i.chunks - 1'b1)) begin
          complete_q[adm_inst] <= (adm_opens ? '0 : complete_q[adm_inst]) + 1'b1;
        end else if (adm_opens) begin
          complete_q[adm_inst] <= '0;
        end
        if (adm_i.kind == AdmEnd) begin
          end_status_q[adm_inst] <= adm_i.status;
          end_bag_q[adm_inst]    <= adm_i.bag;
          end_pos_q[adm_inst]    <= adm_i.error_pos;
          end_blocks_q[adm_inst] <= blocks_taken_q;
          end_adm_q[adm_inst]    <= adm_total_q + 1;
        end
      end

      // A skipped chunk stops release at its bag and carries no status
      if (skip_valid_i && (!bad_found_q[skip_inst] || skip_bag < bad_bag_q[skip_inst])) begin
        bad_found_q[skip_inst] <= 1'b1;
        bad_bag_q[skip_inst]   <= skip_bag;
      end

      // A chunk drained with an error: keep the first bag and the first error in window order
      for (int unsigned r = 0; r < R; r++) begin
        if (drain_bad[r] && (!bad_found_q[drain_inst[r]] ||
            drain_bag[r] < bad_bag_q[drain_inst[r]])) begin
          bad_found_q[drain_inst[r]] <= 1'b1;
          bad_bag_q[drain_inst[r]]   <= drain_bag[r];
        end
        if (drain_bad[r] && (!err_found_q[drain_inst[r]] ||
            drain_bag[r] < err_bag_q[drain_inst[r]] || (drain_bag[r] == err_bag_q[drain_inst[r]]
            && drain_chunk[r] < err_chunk_q[drain_inst[r]]))) begin
          err_found_q[drain_inst[r]] <= 1'b1;
          err_bag_q[drain_inst[r]] <= drain_bag[r];
          err_chunk_q[drain_inst[r]] <= drain_chunk[r];
          err_status_q[drain_inst[r]] <= drain_i[r].status;
          err_pos_q[drain_inst[r]]    <= (32'(drain_chunk[r]) <<
              job_table_i[entry_job_q[drain_i[r].win]].desc.log2_chunk) +
              32'(drain_i[r].error_pos);
        end
      end

      // Count released bags
      if (line_fire) begin
        out_line_q <= pooled_o.last ? '0 : out_line_q + 1'b1;
        if (pooled_o.last) begin
          released_q[inst_head_q] <= released_q[inst_head_q] + 1'b1;
        end
      end
    end
  end

  // Expected job end of the oldest instance
  logic    [InstW-1:0] head;
  logic    [ BagW-1:0] expect_bags;
  status_e             expect_status;
  logic    [ BagW-1:0] expect_bag;
  logic    [     31:0] expect_pos;

  assign head = inst_head_q;

  always_comb begin
    expect_bags = complete_q[head];
    if (bad_found_q[head] && bad_bag_q[head] < expect_bags) begin
      expect_bags = bad_bag_q[head];
    end
    expect_status = end_status_q[head];
    expect_bag    = (end_status_q[head] == StatusOk) ? '0 : end_bag_q[head];
    expect_pos    = (end_status_q[head] == StatusOk) ? '0 : end_pos_q[head];
    if (err_found_q[head]) begin
      expect_status = err_status_q[head];
      expect_bag    = err_bag_q[head];
      expect_pos    = err_pos_q[head];
    end
  end

  // Drain waits, counted only while the output accepts
  logic [WaitW-1:0] drain_wait_q  [R];
  logic             output_moving;

  assign output_moving = pooled_ready_i || !pooled_valid_o;

  for (genvar r = 0; r < R; r++) begin : g_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drain_wait_q[r] <= '0;
      end else if (drain_valid_i[r] && !drain_ready_o[r]) begin
        if (output_moving && drain_wait_q[r] != WaitW'(DrainBound)) begin
          drain_wait_q[r] <= drain_wait_q[r] + 1'b1;
        end
      end else begin
        drain_wait_q[r] <= '0;
      end
    end
  end

  // Property terms, each true when the property holds in this cycle
  logic         p_room;
  logic         p_out_job;
  logic         p_bag_order;
  logic         p_bag_whole;
  logic         p_bag_good;
  logic         p_line_order;
  logic         p_line_last;
  logic         p_token_bags;
  logic         p_token_status;
  logic         p_token_error;
  logic         p_token_blocks;
  logic         p_token_window;
  logic         p_blocks_bound;
  logic         p_window_bound;
  logic [R-1:0] p_drain_wait;
  logic [ 31:0] blocks_returned;
  logic [ 31:0] win_freed;
  logic         out_line;
  logic         out_token;

  assign blocks_returned = blocks_returned_q + 32'(blocks_freed_o);
  assign win_freed = win_freed_q + 32'(win_free_o);
  assign out_line = pooled_valid_o && !pooled_o.job_end;
  assign out_token = pooled_valid_o && pooled_o.job_end;

  assign p_room = !adm_opens || 32'(inst_count_q) < InstDepth;
  assign p_out_job = !pooled_valid_o || (inst_count_q != '0 && out_job == inst_job_q[head]);
  assign p_bag_order = !out_line || pooled_o.bag == released_q[head];
  assign p_bag_whole = !out_line || pooled_o.bag < complete_q[head];
  assign p_bag_good = !out_line || !bad_found_q[head] || pooled_o.bag < bad_bag_q[head];
  assign p_line_order = !out_line || pooled_o.line == out_line_q;
  assign p_line_last = !out_line ||
      pooled_o.last == ((LineW + 1)'(pooled_o.line) + 1'b1 == lines_of(
      out_job
  ));
  assign p_token_bags = !out_token || (out_line_q == '0 && !(adm_open_q && head == inst_open_q)
      && pooled_o.bags == released_q[head] && pooled_o.bags == expect_bags);
  assign p_token_status = !out_token || pooled_o.status == expect_status;
  assign p_token_error = !out_token || (pooled_o.error_bag == expect_bag &&
      pooled_o.error_pos == expect_pos);
  assign p_token_blocks = !out_token || blocks_returned >= end_blocks_q[head];
  assign p_token_window = !out_token || win_freed >= end_adm_q[head];
  assign p_blocks_bound = blocks_returned <= blocks_taken_q;
  assign p_window_bound = win_freed <= adm_total_q;

  for (genvar r = 0; r < R; r++) begin : g_wait_term
    assign p_drain_wait[r] = drain_wait_q[r] < WaitW'(DrainBound);
  end

`ifdef FORMAL
  // Environment of the unit contracts, at small sizes
  logic reset_done = 1'b0;

  always @(posedge clk_i) begin
    reset_done <= 1'b1;
  end

  always @(*) begin
    assume (rst_ni == reset_done);
  end

  // A narrowed environment for the deep proofs: good chunks only, no skips, output always ready
  always @(*) begin
    if (Narrow) begin
      assume (pooled_ready_i && !skip_valid_i);
      assume (!adm_valid_i || (adm_i.job == '0 && adm_i.kind != AdmEmpty &&
          (adm_i.kind != AdmChunk || adm_i.chunks == ChunkW'(MaxFormalChunks))));
    end
  end

  // Job table: fixed per slot, small rows; the choices start free and hold. C only enters the
  // error position here, so it is held at 16 to keep shifts out of the proof.
  logic [J*DimW-1:0] dim_choice;
  logic [   J*4-1:0] log2_chunk_choice;
  logic [   J*2-1:0] pool_choice;

  always_ff @(posedge clk_i) begin
    dim_choice        <= dim_choice;
    log2_chunk_choice <= log2_chunk_choice;
    pool_choice       <= pool_choice;
  end

  always @(*) begin
    for (int unsigned j = 0; j < J; j++) begin
      assume (job_table_i[j].desc.dim == dim_choice[j*DimW+:DimW]);
      assume (job_table_i[j].desc.log2_chunk == log2_chunk_choice[j*4+:4]);
      assume (job_table_i[j].desc.pool == pool_choice[j*2+:2]);
      assume (32'(dim_choice[j*DimW+:DimW]) >= 1 && 32'(dim_choice[j*DimW+:DimW]) <= MaxFormalDim);
      assume (log2_chunk_choice[j*4+:4] == 4'(MinLog2Chunk));
    end
  end

  // Job slots in flight, from the first admission to the job end token
  logic [J-1:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      if (token_fire) begin
        in_flight_q[out_job] <= 1'b0;
      end
      if (adm_opens) begin
        in_flight_q[adm_job] <= 1'b1;
      end
    end
  end

  // Admission sequence: bags in order, chunks in order, one END per job
  logic              open_q;
  logic [  JobW-1:0] open_job_q;
  logic              mid_bag_q;
  logic [  BagW-1:0] next_bag_q;
  logic [ChunkW-1:0] next_chunk_q;
  logic [ChunkW-1:0] chunks_q;
  logic [  BagW-1:0] bag_expect;
  logic              stop_status;

  assign bag_expect  = open_q ? next_bag_q : '0;
  assign stop_status = adm_i.status inside {StatusOutOfRange, StatusReadError, StatusAborted};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      open_job_q   <= '0;
      mid_bag_q    <= 1'b0;
      next_bag_q   <= '0;
      next_chunk_q <= '0;
      chunks_q     <= '0;
    end else if (adm_fire) begin
      open_q     <= (adm_i.kind != AdmEnd);
      open_job_q <= adm_job;
      if (adm_i.kind == AdmChunk) begin
        mid_bag_q    <= (adm_i.chunk != adm_i.chunks - 1'b1);
        next_chunk_q <= adm_i.chunk + 1'b1;
        chunks_q     <= adm_i.chunks;
        next_bag_q   <= (adm_i.chunk == adm_i.chunks - 1'b1) ? adm_i.bag + 1'b1 : adm_i.bag;
      end else begin
        mid_bag_q  <= 1'b0;
        next_bag_q <= adm_i.bag + 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && adm_valid_i) begin
      // Window credit, block credit and window index
      assume (adm_i.win == adm_total_q[WinW-1:0]);
      assume (adm_total_q - win_freed_q < Window);
      if (!Wrap) assume (adm_total_q < Window);
      assume (blocks_taken_q - blocks_returned_q + adm_blocks <= Blocks);
      assume (adm_i.kind != 2'd3);

      // Job slot: the open job, or a slot whose previous job has completed
      if (open_q) begin
        assume (adm_job == open_job_q);
      end else begin
        assume (32'(adm_job) < J && !in_flight_q[adm_job]);
      end

      if (open_q && mid_bag_q) begin
        // Inside a bag: its next chunk, or a stop
        if (adm_i.kind == AdmChunk) begin
          assume (adm_i.bag == next_bag_q && adm_i.chunk == next_chunk_q &&
              adm_i.chunks == chunks_q);
        end else begin
          assume (adm_i.kind == AdmEnd && stop_status && adm_i.bag == next_bag_q);
        end
      end else begin
        // At a bag boundary: a new bag, an empty bag or the end
        unique case (adm_i.kind)
          AdmChunk: begin
            assume (adm_i.bag == bag_expect && adm_i.chunk == '0 && adm_i.chunks >= 1 &&
                32'(adm_i.chunks) <= MaxFormalChunks);
          end
          AdmEmpty: begin
            assume (adm_i.bag == bag_expect && adm_i.chunk == '0 && adm_i.chunks == '0);
          end
          default: begin
            assume ((adm_i.status == StatusOk && adm_i.bag == '0 && adm_i.error_pos == '0) ||
                (stop_status && adm_i.bag == bag_expect));
          end
        endcase
      end
    end
  end

  // Drains: one admitted chunk per reducer at a time, lines in order, payload held while stalled
  logic   [R-1:0] drain_stall_q;
  drain_t         drain_held_q  [R];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_stall_q <= '0;
    end else begin
      drain_stall_q <= drain_valid_i & ~drain_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < R; r++) begin
      drain_held_q[r] <= drain_i[r];
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned r = 0; r < R; r++) begin
        if (drain_stall_q[r]) begin
          assume (drain_valid_i[r] && drain_i[r] == drain_held_q[r]);
        end
        if (r >= ActiveReducers) begin
          assume (!drain_valid_i[r]);
        end
        if (drain_valid_i[r]) begin
          assume (drain_i[r].status inside {StatusOk, StatusOutOfRange, StatusReadError});
          if (Narrow) assume (drain_i[r].status == StatusOk && !drain_i[r].empty);
          if (drain_busy_q[r]) begin
            assume (drain_i[r].win == drain_win_q[r] && drain_i[r].line == drain_line_q[r] &&
                !drain_i[r].empty);
          end else begin
            assume (32'(drain_i[r].win) < Window);
            assume (entry_live_q[drain_i[r].win] && entry_kind_q[drain_i[r].win] == AdmChunk &&
                !entry_started_q[drain_i[r].win] && !entry_done_q[drain_i[r].win] &&
                drain_i[r].line == '0);
            for (int unsigned other = 0; other < R; other++) begin
              if (other < r && drain_start[other]) begin
                assume (drain_i[other].win != drain_i[r].win);
              end
            end
          end
          if (drain_i[r].empty) begin
            assume (drain_i[r].last && drain_i[r].line == '0);
          end else begin
            assume (drain_i[r].last == ((LineW + 1)'(drain_i[r].line) + 1'b1 ==
                                        lines_of(entry_job_q[drain_i[r].win])));
          end
        end
      end

      // Skips cancel admitted chunks that no reducer has started
      if (skip_valid_i) begin
        assume (32'(skip_win_i) < Window);
        assume (entry_live_q[skip_win_i] && entry_kind_q[skip_win_i] == AdmChunk &&
            !entry_started_q[skip_win_i] && !entry_done_q[skip_win_i]);
        for (int unsigned r = 0; r < R; r++) begin
          assume (!drain_start[r] || drain_i[r].win != skip_win_i);
        end
      end
    end
  end

  // Properties
  always @(posedge clk_i) begin
    if (rst_ni) begin
      a_room : assert (p_room);
      a_out_job : assert (p_out_job);
      a_bag_order : assert (p_bag_order);
      a_bag_whole : assert (p_bag_whole);
      a_bag_good : assert (p_bag_good);
      a_line_order : assert (p_line_order);
      a_line_last : assert (p_line_last);
      a_token_bags : assert (p_token_bags);
      a_token_status : assert (p_token_status);
      a_token_error : assert (p_token_error);
      a_token_blocks : assert (p_token_blocks);
      a_token_window : assert (p_token_window);
      a_blocks_bound : assert (p_blocks_bound);
      a_window_bound : assert (p_window_bound);
      a_drain_wait : assert (&p_drain_wait);
    end
  end

  // Reachability of the interesting cases
  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_second_bag : cover (line_fire && pooled_o.bag == 32'd1);
      c_token_error : cover (token_fire && pooled_o.status != StatusOk && pooled_o.bags >= 1);
      c_two_lines : cover (line_fire && pooled_o.last && pooled_o.line > 0);
      c_window_full : cover (adm_total_q - win_freed_q == 8);
    end
  end
`else
  // Properties
  a_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_room);
  a_out_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_out_job);
  a_bag_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_bag_order);
  a_bag_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_bag_whole);
  a_bag_good :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_bag_good);
  a_line_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_line_order);
  a_line_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_line_last);
  a_token_bags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_token_bags);
  a_token_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_token_status);
  a_token_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_token_error);
  a_token_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_token_blocks);
  a_token_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_token_window);
  a_blocks_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_blocks_bound);
  a_window_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_window_bound);
  a_drain_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &p_drain_wait);
`endif

endmodule
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */

`ifdef FORMAL
// Merge under proof at small sizes
module cur_merge_order_formal #(
    parameter int unsigned FormalWindow = 16,
    parameter int unsigned FormalDim    = 40,
    parameter bit          Wrap         = 1'b0,
    parameter bit          Narrow       = 1'b0,
    parameter int unsigned Drainers     = 2
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input cur_pkg::job_t   [              1:0]        job_table_i,
    input logic                                       adm_valid_i,
    input cur_pkg::adm_t                              adm_i,
    input logic                                       skip_valid_i,
    input logic            [cur_pkg::WinW-1:0]        skip_win_i,
    input logic            [              1:0]        drain_valid_i,
    input cur_pkg::drain_t [              1:0]        drain_i,
    input logic            [              1:0][255:0] drain_data_i,
    input logic                                       pooled_ready_i
);

  // Two reducers, eight lanes, two jobs, eight merge blocks and 16 window entries. The
  // window is cut below the shipped 256 and never wraps, because the admission count stays
  // under it, so the unit sees exactly the traces of the full window.
  localparam cur_pkg::cfg_t CfgFormal = '{
      ports: 1,
      reducers: 2,
      lanes: 8,
      reads: 32,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 256,
      window: FormalWindow,
      jobs: 2,
      idx_blocks: 256,
      idx_unslotted: 32,
      training: 1'b0,
      cache_lines: 0
  };

  logic                     adm_ready;
  logic                     skip_ready;
  logic             [  1:0] drain_ready;
  logic                     win_free;
  logic             [ 15:0] blocks_freed;
  logic                     pooled_valid;
  cur_pkg::pooled_t         pooled;
  logic             [255:0] pooled_data;

  cur_merge #(
      .Cfg(CfgFormal)
  ) u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_table_i   (job_table_i),
      .adm_valid_i   (adm_valid_i),
      .adm_ready_o   (adm_ready),
      .adm_i         (adm_i),
      .skip_valid_i  (skip_valid_i),
      .skip_ready_o  (skip_ready),
      .skip_win_i    (skip_win_i),
      .drain_valid_i (drain_valid_i),
      .drain_ready_o (drain_ready),
      .drain_i       (drain_i),
      .drain_data_i  (drain_data_i),
      .win_free_o    (win_free),
      .blocks_freed_o(blocks_freed),
      .pooled_valid_o(pooled_valid),
      .pooled_ready_i(pooled_ready_i),
      .pooled_o      (pooled),
      .pooled_data_o (pooled_data)
  );

  cur_merge_order_props #(
      .Cfg           (CfgFormal),
      .DrainBound    (24),
      .MaxFormalDim  (FormalDim),
      .ActiveReducers(Drainers),
      .InstDepth     (2),
      .Wrap          (Wrap),
      .Narrow        (Narrow)
  ) u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_table_i   (job_table_i),
      .adm_valid_i   (adm_valid_i),
      .adm_ready_o   (adm_ready),
      .adm_i         (adm_i),
      .skip_valid_i  (skip_valid_i),
      .skip_ready_o  (skip_ready),
      .skip_win_i    (skip_win_i),
      .drain_valid_i (drain_valid_i),
      .drain_ready_o (drain_ready),
      .drain_i       (drain_i),
      .drain_data_i  (drain_data_i),
      .win_free_o    (win_free),
      .blocks_freed_o(blocks_freed),
      .pooled_valid_o(pooled_valid),
      .pooled_ready_i(pooled_ready_i),
      .pooled_o      (pooled),
      .pooled_data_o (pooled_data)
  );

  // Combines whose operands are combines, and a window index used a second time
  logic [1:0] combines_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      combines_q <= '0;
    end else if (u_merge.u_proc.state_q == 3'd4 && u_merge.u_proc.run_last && combines_q != '1) begin
      combines_q <= combines_q + 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_combine : cover (u_merge.u_proc.state_q == 3'd4 && u_merge.u_proc.run_last);
      c_combine_two_levels :
      cover (u_merge.u_proc.state_q == 3'd4 && u_merge.u_proc.run_last &&
          u_merge.u_proc.result_level_q == 5'd2 && combines_q == 2'd2);
      c_window_wrap : cover (u_merge.fetch_go && u_merge.fetch_count_q[cur_pkg::WinW]);
    end
  end

endmodule
`endif
