// Split admission and credit properties

// The checker watches every port of its unit and uses only some of them, and its file is
// named for the proof rather than the module.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off DECLFILENAME */
module cur_split_credit_props #(
    parameter cur_pkg::cfg_t Cfg = cur_pkg::CfgDefault,
    parameter int unsigned MaxFormalLen = 40
) (
    input logic                                                        clk_i,
    input logic                                                        rst_ni,
    input cur_pkg::job_t       [     Cfg.jobs-1:0]                     job_table_i,
    input logic                [     Cfg.jobs-1:0]                     abort_i,
    input logic                                                        bag_valid_i,
    input logic                                                        bag_ready_o,
    input cur_pkg::bag_t                                               bag_i,
    input logic                                                        fetch_valid_o,
    input logic                                                        fetch_ready_i,
    input cur_pkg::fetch_t                                             fetch_o,
    input logic                                                        ready_valid_i,
    input logic                                                        ready_ready_o,
    input logic                [cur_pkg::WinW-1:0]                     ready_win_i,
    input logic                                                        grant_valid_o,
    input logic                                                        grant_ready_i,
    input cur_pkg::grant_t                                             grant_o,
    input logic                                                        adm_valid_o,
    input logic                                                        adm_ready_i,
    input cur_pkg::adm_t                                               adm_o,
    input logic                                                        skip_valid_o,
    input logic                                                        skip_ready_i,
    input logic                [cur_pkg::WinW-1:0]                     skip_win_o,
    input logic                                                        win_free_i,
    input logic                [             15:0]                     blocks_freed_i,
    input logic                [ Cfg.reducers-1:0]                     slot_free_valid_i,
    input cur_pkg::slot_free_t [ Cfg.reducers-1:0]                     slot_free_i,
    input logic                [ Cfg.reducers-1:0]                     line_done_i,
    input logic                [    Cfg.ports-1:0]                     stop_valid_i,
    input cur_pkg::stop_t      [    Cfg.ports-1:0]                     stop_i,
    input logic                [    Cfg.ports-1:0]                     issued_valid_i,
    input logic                [    Cfg.ports-1:0][ cur_pkg::RedW-1:0] issued_reducer_i,
    input logic                [    Cfg.ports-1:0][cur_pkg::SlotW-1:0] issued_slot_i
);

  import cur_pkg::*;

  localparam int unsigned J = Cfg.jobs;
  localparam int unsigned R = Cfg.reducers;
  localparam int unsigned P = Cfg.ports;
  localparam int unsigned S = Cfg.slots;
  localparam int unsigned Window = Cfg.window;
  localparam int unsigned WinIdxW = $clog2(Window);
  localparam int unsigned Blocks = merge_blocks(Cfg);
  localparam int unsigned BlockLog2 = $clog2(MergeBlockLines * Cfg.lanes);
  localparam int unsigned RedIdxW = $clog2(R);

  // Match the grant unit, which frees a group at the gather's report only where one port feeds
  // the reducer and otherwise holds it until the reducer drains the chunk.
  function automatic bit early_free(int unsigned r);
    return (R >= P) || ((P - r + R - 1) / R == 1);
  endfunction

  // Merge blocks of one chunk, and log2 of its slot group
  function automatic logic [31:0] blocks_of(logic [JobW-1:0] job);
    return (32'(job_table_i[job].desc.dim) + (1 << BlockLog2) - 1) >> BlockLog2;
  endfunction

  function automatic logic [1:0] group_of(logic [JobW-1:0] job);
    logic [DimW-1:0] dim;
    dim = job_table_i[job].desc.dim;
    if (dim <= 11'd128) return 2'd0;
    if (dim <= 11'd256) return 2'd1;
    if (dim <= 11'd512) return 2'd2;
    return 2'd3;
  endfunction

  // Handshakes seen at the ports
  logic            bag_fire;
  logic            adm_fire;
  logic            fetch_fire;
  logic            ready_fire;
  logic            grant_fire;
  logic            skip_fire;
  logic            take;
  logic [JobW-1:0] adm_job;
  logic [JobW-1:0] bag_job;

  assign bag_fire   = bag_valid_i && bag_ready_o;
  assign adm_fire   = adm_valid_o && adm_ready_i;
  assign fetch_fire = fetch_valid_o && fetch_ready_i;
  assign ready_fire = ready_valid_i && ready_ready_o;
  assign grant_fire = grant_valid_o && grant_ready_i;
  assign skip_fire  = skip_valid_o && skip_ready_i;
  assign take       = grant_fire && !grant_o.cancel;
  assign adm_job    = adm_o.job;
  assign bag_job    = bag_i.job;

  // Credit ledgers
  logic [31:0] adm_total_q;
  logic [31:0] win_freed_q;
  logic [31:0] blocks_taken_q;
  logic [31:0] blocks_returned_q;
  logic [31:0] adm_blocks;

  assign adm_blocks = (adm_fire && adm_o.kind == AdmChunk) ? blocks_of(adm_job) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_total_q       <= '0;
      win_freed_q       <= '0;
      blocks_taken_q    <= '0;
      blocks_returned_q <= '0;
    end else begin
      adm_total_q       <= adm_total_q + 32'(adm_fire);
      win_freed_q       <= win_freed_q + 32'(win_free_i);
      blocks_taken_q    <= blocks_taken_q + adm_blocks;
      blocks_returned_q <= blocks_returned_q + 32'(blocks_freed_i);
    end
  end

  // Jobs: open from the first bag entry taken to the END admitted; END taken but not admitted
  logic [MaxJobs-1:0] job_open_q;
  logic [MaxJobs-1:0] end_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q <= '0;
      end_owed_q <= '0;
    end else begin
      if (adm_fire && adm_o.kind == AdmEnd) begin
        job_open_q[adm_job] <= 1'b0;
        end_owed_q[adm_job] <= 1'b0;
      end
      if (bag_fire) begin
        job_open_q[bag_job] <= 1'b1;
        if (bag_i.last) begin
          end_owed_q[bag_job] <= 1'b1;
        end
      end
    end
  end

  // Previous admission, for the order of entries
  logic                   prev_valid_q;
  adm_kind_e              prev_kind_q;
  logic      [  JobW-1:0] prev_job_q;
  logic      [  BagW-1:0] prev_bag_q;
  logic      [ChunkW-1:0] prev_chunk_q;
  logic      [ChunkW-1:0] prev_chunks_q;
  logic                   prev_mid_bag;

  assign prev_mid_bag = prev_valid_q && prev_kind_q == AdmChunk &&
      prev_chunk_q != prev_chunks_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
    end else if (adm_fire) begin
      prev_valid_q <= (adm_o.kind != AdmEnd);
    end
  end

  always_ff @(posedge clk_i) begin
    if (adm_fire) begin
      prev_kind_q   <= adm_o.kind;
      prev_job_q    <= adm_job;
      prev_bag_q    <= adm_o.bag;
      prev_chunk_q  <= adm_o.chunk;
      prev_chunks_q <= adm_o.chunks;
    end
  end

  // Window entries: job from the fetch, then ready, grant or cancel, and skip
  logic [   JobW-1:0] win_job_q       [Window];
  logic [ Window-1:0] win_fetched_q;
  logic [ Window-1:0] win_ready_q;
  logic [ Window-1:0] win_granted_q;
  logic [ Window-1:0] win_cancelled_q;
  logic [ Window-1:0] win_skipped_q;
  logic [WinIdxW-1:0] fetch_index;
  logic [WinIdxW-1:0] ready_index;
  logic [WinIdxW-1:0] grant_index;
  logic [WinIdxW-1:0] skip_index;

  assign fetch_index = fetch_o.win[WinIdxW-1:0];
  assign ready_index = ready_win_i[WinIdxW-1:0];
  assign grant_index = grant_o.win[WinIdxW-1:0];
  assign skip_index  = skip_win_o[WinIdxW-1:0];

  always_ff @(posedge clk_i) begin
    if (fetch_fire) begin
      win_job_q[fetch_index] <= fetch_o.job;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_fetched_q   <= '0;
      win_ready_q     <= '0;
      win_granted_q   <= '0;
      win_cancelled_q <= '0;
      win_skipped_q   <= '0;
    end else begin
      if (ready_fire) begin
        win_ready_q[ready_index] <= 1'b1;
      end
      if (grant_fire) begin
        win_granted_q[grant_index]   <= 1'b1;
        win_cancelled_q[grant_index] <= grant_o.cancel;
      end
      if (skip_fire) begin
        win_skipped_q[skip_index] <= 1'b1;
      end
      if (fetch_fire) begin
        win_fetched_q[fetch_index]   <= 1'b1;
        win_ready_q[fetch_index]     <= 1'b0;
        win_granted_q[fetch_index]   <= 1'b0;
        win_cancelled_q[fetch_index] <= 1'b0;
        win_skipped_q[fetch_index]   <= 1'b0;
      end
    end
  end

  // Slot groups held per reducer until their chunk has issued or drained, and chunks not drained
  logic [      S-1:0] held_q        [R];
  logic [      S-1:0] group_base_q  [R];
  logic [        1:0] group_log2_q  [R] [S];
  logic [        1:0] tenants_q     [R] [S];
  logic [      S-1:0] take_mask;
  logic [        1:0] take_log2;
  logic [RedIdxW-1:0] grant_reducer;

  assign grant_reducer = grant_o.reducer[RedIdxW-1:0];

  assign take_log2 = group_of(win_job_q[grant_index]);
  assign take_mask = S'(((1 << (1 << take_log2)) - 1) << grant_o.slot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < R; r++) begin
        held_q[r]       <= '0;
        group_base_q[r] <= '0;
        for (int unsigned b = 0; b < S; b++) begin
          tenants_q[r][b] <= '0;
        end
      end
    end else begin
      for (int unsigned r = 0; r < R; r++) begin
        logic [S-1:0] held;
        logic [S-1:0] based;
        held  = held_q[r];
        based = group_base_q[r];
        for (int unsigned p = 0; p < P; p++) begin
          if (early_free(r) && issued_valid_i[p] && 32'(issued_reducer_i[p]) == r) begin
            held = held & ~S'(((1 << (1 << group_log2_q[r][issued_slot_i[p]])) - 1)
                << issued_slot_i[p]);
            based[issued_slot_i[p]] = 1'b0;
          end
        end
        if (!early_free(r) && slot_free_valid_i[r]) begin
          held = held & ~S'(((1 << (1 << group_log2_q[r][slot_free_i[r].slot])) - 1)
              << slot_free_i[r].slot);
          based[slot_free_i[r].slot] = 1'b0;
        end
        if (take && 32'(grant_o.reducer) == r) begin
          held = held | take_mask;
          based[grant_o.slot] = 1'b1;
        end
        held_q[r]       <= held;
        group_base_q[r] <= based;
        for (int unsigned b = 0; b < S; b++) begin
          tenants_q[r][b] <= tenants_q[r][b]
              + 2'(take && 32'(grant_o.reducer) == r && 32'(grant_o.slot) == b)
              - 2'(slot_free_valid_i[r] && 32'(slot_free_i[r].slot) == b);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      group_log2_q[grant_reducer][grant_o.slot] <= take_log2;
    end
  end

  // Property terms, each true when the property holds in this cycle
  logic p_window_cap;
  logic p_blocks_cap;
  logic p_win_index;
  logic p_end_owed;
  logic p_entry_open;
  logic p_adm_order;
  logic p_grant_once;
  logic p_skip_once;
  logic p_slot_owner;
  logic p_slot_place;
  logic order_ok;

  assign p_window_cap = adm_total_q - win_freed_q <= Window;
  assign p_blocks_cap = blocks_taken_q - blocks_returned_q <= Blocks;
  assign p_win_index  = !adm_valid_o || adm_o.win == adm_total_q[WinW-1:0];
  assign p_end_owed   = !adm_fire || adm_o.kind != AdmEnd || end_owed_q[adm_job];
  assign p_entry_open = !adm_fire || adm_o.kind == AdmEnd || job_open_q[adm_job];

  // Next entry: the bag's next chunk, the job's next bag, or the END
  always_comb begin
    order_ok = 1'b1;
    if (adm_valid_o) begin
      if (adm_o.kind == AdmChunk) begin
        order_ok = adm_o.chunks != '0 && adm_o.chunk < adm_o.chunks;
      end else if (adm_o.kind == AdmEmpty) begin
        order_ok = adm_o.chunk == '0 && adm_o.chunks == '0;
      end else begin
        order_ok = adm_o.kind == AdmEnd;
      end
      if (prev_mid_bag) begin
        order_ok &= adm_o.job == prev_job_q && (adm_o.kind == AdmEnd ||
            (adm_o.kind == AdmChunk && adm_o.bag == prev_bag_q &&
            adm_o.chunk == prev_chunk_q + 1'b1 && adm_o.chunks == prev_chunks_q));
      end else if (prev_valid_q) begin
        order_ok &= adm_o.job == prev_job_q && (adm_o.kind == AdmEnd ||
            (adm_o.bag == prev_bag_q + 1'b1 && adm_o.chunk == '0));
      end else if (adm_o.kind != AdmEnd) begin
        order_ok &= adm_o.bag == '0 && adm_o.chunk == '0;
      end
    end
  end

  assign p_adm_order = order_ok;
  assign p_grant_once = !grant_fire || (win_ready_q[grant_index] && !win_granted_q[grant_index]);
  assign p_skip_once = !skip_fire || (win_ready_q[skip_index] && !win_skipped_q[skip_index] &&
      !(win_granted_q[skip_index] && !win_cancelled_q[skip_index]));
  assign p_slot_owner = !take || (32'(grant_o.reducer) < R &&
      (held_q[grant_reducer] & take_mask) == '0 && tenants_q[grant_reducer][grant_o.slot] < 2'd2);
  assign p_slot_place = !take || ((32'(grant_o.slot) & ((1 << take_log2) - 1)) == 0 &&
      32'(grant_o.slot) + (1 << take_log2) <= S &&
      (R < P || 32'(grant_o.port) == 32'(grant_o.reducer) % P));

`ifdef FORMAL
  // Environment of the unit contracts, at small sizes
  logic reset_done = 1'b0;

  always @(posedge clk_i) begin
    reset_done <= 1'b1;
  end

  always @(*) begin
    assume (rst_ni == reset_done);
  end

  // Job table: fixed per slot; the choices start free and hold
  logic [J*DimW-1:0] dim_choice;
  logic [   J*4-1:0] log2_chunk_choice;

  always_ff @(posedge clk_i) begin
    dim_choice        <= dim_choice;
    log2_chunk_choice <= log2_chunk_choice;
  end

  always @(*) begin
    for (int unsigned j = 0; j < J; j++) begin
      assume (job_table_i[j].desc.dim == dim_choice[j*DimW+:DimW]);
      assume (job_table_i[j].desc.log2_chunk == log2_chunk_choice[j*4+:4]);
      assume (32'(dim_choice[j*DimW+:DimW]) >= 1 && 32'(dim_choice[j*DimW+:DimW]) <= MaxDim);
      assume (log2_chunk_choice[j*4+:4] inside {4'd4, 4'd5});
    end
  end

  // Bag stream: per job, bags in order then one END; a job slot is reused only after its END
  logic            stream_open_q;
  logic [JobW-1:0] stream_job_q;
  logic [BagW-1:0] stream_bag_q;
  logic            bag_stall_q;
  bag_t            bag_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_open_q <= 1'b0;
      stream_job_q  <= '0;
      stream_bag_q  <= '0;
      bag_stall_q   <= 1'b0;
    end else begin
      bag_stall_q <= bag_valid_i && !bag_ready_o;
      if (bag_fire) begin
        stream_open_q <= !bag_i.last;
        stream_job_q  <= bag_job;
        stream_bag_q  <= bag_i.bag + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    bag_held_q <= bag_i;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (bag_stall_q) begin
        assume (bag_valid_i && bag_i == bag_held_q);
      end
      if (bag_valid_i) begin
        if (stream_open_q) begin
          assume (bag_job == stream_job_q);
        end else begin
          assume (32'(bag_job) < J && !job_open_q[bag_job] && !end_owed_q[bag_job]);
        end
        if (bag_i.last) begin
          assume ((bag_i.status == StatusOk && bag_i.bag == (stream_open_q ? stream_bag_q : '0))
              || (bag_i.status inside {StatusOffsetOrder, StatusBagTooLong, StatusReadError} &&
              bag_i.bag == (stream_open_q ? stream_bag_q : '0)));
        end else begin
          assume (bag_i.bag == (stream_open_q ? stream_bag_q : '0));
          assume (32'(bag_i.len) <= MaxFormalLen);
        end
      end
    end
  end

  // Kind of each admitted entry, for the order in which merge frees them
  adm_kind_e               win_kind_q[Window];
  logic      [WinIdxW-1:0] oldest;

  assign oldest = win_freed_q[WinIdxW-1:0];

  always_ff @(posedge clk_i) begin
    if (adm_fire) begin
      win_kind_q[adm_o.win[WinIdxW-1:0]] <= adm_o.kind;
    end
  end

  // Index readiness in fetch order, for fetched chunks only
  logic [ Window-1:0][WinW-1:0] fetched_win_q;
  logic [  WinIdxW:0]           fetched_count_q;
  logic [WinIdxW-1:0]           fetched_head_q;
  logic [WinIdxW-1:0]           fetched_tail_q;
  logic                         ready_stall_q;
  logic [   WinW-1:0]           ready_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_count_q <= '0;
      fetched_head_q  <= '0;
      fetched_tail_q  <= '0;
      ready_stall_q   <= 1'b0;
    end else begin
      ready_stall_q <= ready_valid_i && !ready_ready_o;
      if (fetch_fire) begin
        fetched_tail_q <= fetched_tail_q + 1'b1;
      end
      if (ready_fire) begin
        fetched_head_q <= fetched_head_q + 1'b1;
      end
      fetched_count_q <= fetched_count_q + (WinIdxW + 1)'(fetch_fire) - (WinIdxW + 1)'(ready_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    ready_held_q <= ready_win_i;
    if (fetch_fire) begin
      fetched_win_q[fetched_tail_q] <= fetch_o.win;
    end
  end

  // Take every grant at once, as idx does. A cancel that waited here could reach idx after merge
  // had freed its skipped entry and split had fetched a new chunk into it.
  always @(*) begin
    assume (grant_ready_i);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (ready_stall_q) begin
        assume (ready_valid_i && ready_win_i == ready_held_q);
      end
      if (ready_valid_i) begin
        assume (fetched_count_q != '0 && ready_win_i == fetched_win_q[fetched_head_q]);
      end

      // Merge frees entries in window order, a chunk only once it was drained or skipped
      if (win_free_i) begin
        assume (adm_total_q != win_freed_q);
        assume (win_kind_q[oldest] != AdmChunk || (win_granted_q[oldest] &&
            !win_cancelled_q[oldest]) || win_skipped_q[oldest]);
      end
      assume (32'(blocks_freed_i) <= blocks_taken_q - blocks_returned_q);

      // Gathers report each granted chunk once, and reducers drain only chunks that hold a group
      for (int unsigned p = 0; p < P; p++) begin
        if (issued_valid_i[p]) begin
          assume (32'(issued_reducer_i[p]) < R && group_base_q[issued_reducer_i[p]][issued_slot_i[p]]);
        end
      end
      for (int unsigned r = 0; r < R; r++) begin
        if (slot_free_valid_i[r]) begin
          assume (tenants_q[r][slot_free_i[r].slot] != '0);
        end
      end

      // Stops name an open job
      for (int unsigned p = 0; p < P; p++) begin
        if (stop_valid_i[p]) begin
          assume (32'(stop_i[p].job) < J && job_open_q[stop_i[p].job] &&
              stop_i[p].status inside {StatusOutOfRange, StatusReadError});
        end
      end
    end
  end

  // Properties
  always @(posedge clk_i) begin
    if (rst_ni) begin
      a_window_cap : assert (p_window_cap);
      a_blocks_cap : assert (p_blocks_cap);
      a_win_index : assert (p_win_index);
      a_end_owed : assert (p_end_owed);
      a_entry_open : assert (p_entry_open);
      a_adm_order : assert (p_adm_order);
      a_grant_once : assert (p_grant_once);
      a_skip_once : assert (p_skip_once);
      a_slot_owner : assert (p_slot_owner);
      a_slot_place : assert (p_slot_place);
    end
  end

  // Reachability of the interesting cases
  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_window_full : cover (adm_total_q - win_freed_q == Window);
      c_blocks_full : cover (blocks_taken_q - blocks_returned_q == Blocks);
      c_stop_end :
      cover (adm_fire && adm_o.kind == AdmEnd && adm_o.status == StatusReadError && prev_mid_bag);
      c_group_eight : cover (take && take_log2 == 2'd3);
      c_cancel : cover (skip_fire);
      c_two_jobs : cover (adm_fire && adm_o.kind == AdmEnd && adm_total_q > 4 && adm_job != 0);
      c_second_tenant : cover (take && tenants_q[grant_reducer][grant_o.slot] != '0);
      c_drain_shared : cover (slot_free_valid_i[0] && tenants_q[0][slot_free_i[0].slot] == 2'd2);
    end
  end
`else
  // Properties
  a_window_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_window_cap);
  a_blocks_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_blocks_cap);
  a_win_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_win_index);
  a_end_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_end_owed);
  a_entry_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_entry_open);
  a_adm_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_adm_order);
  a_grant_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_grant_once);
  a_skip_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_skip_once);
  a_slot_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_slot_owner);
  a_slot_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_slot_place);
`endif

endmodule
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */

`ifdef FORMAL
// Split under proof at small sizes
module cur_split_credit_formal (
    input logic                                                        clk_i,
    input logic                                                        rst_ni,
    input cur_pkg::job_t       [              1:0]                     job_table_i,
    input logic                [              1:0]                     abort_i,
    input logic                                                        bag_valid_i,
    input cur_pkg::bag_t                                               bag_i,
    input logic                                                        fetch_ready_i,
    input logic                                                        ready_valid_i,
    input logic                [cur_pkg::WinW-1:0]                     ready_win_i,
    input logic                                                        grant_ready_i,
    input logic                                                        adm_ready_i,
    input logic                                                        skip_ready_i,
    input logic                                                        win_free_i,
    input logic                [             15:0]                     blocks_freed_i,
    input logic                [              1:0]                     slot_free_valid_i,
    input cur_pkg::slot_free_t [              1:0]                     slot_free_i,
    input logic                [              1:0]                     line_done_i,
    input logic                [              0:0]                     stop_valid_i,
    input cur_pkg::stop_t      [              0:0]                     stop_i,
    input logic                [              0:0]                     issued_valid_i,
    input logic                [              0:0][ cur_pkg::RedW-1:0] issued_reducer_i,
    input logic                [              0:0][cur_pkg::SlotW-1:0] issued_slot_i
);

  // Two reducers, one port, eight lanes, two jobs, 32 merge blocks and 4 window entries. The
  // window credit is what bounds the live entries, so a window of 4 behaves as 256 does.
  localparam cur_pkg::cfg_t CfgFormal = '{
      ports: 1,
      reducers: 2,
      lanes: 8,
      reads: 32,
      rob_beats: 512,
      slots: 8,
      acc_words: 1024,
      merge_words: 1024,
      window: 4,
      jobs: 2,
      idx_blocks: 256,
      idx_unslotted: 32,
      training: 1'b0,
      cache_lines: 0
  };

  logic                                bag_ready;
  logic                                fetch_valid;
  cur_pkg::fetch_t                     fetch;
  logic                                ready_ready;
  logic                                grant_valid;
  cur_pkg::grant_t                     grant;
  logic                                adm_valid;
  cur_pkg::adm_t                       adm;
  logic                                skip_valid;
  logic            [cur_pkg::WinW-1:0] skip_win;

  cur_split #(
      .Cfg(CfgFormal)
  ) u_split (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_table_i      (job_table_i),
      .abort_i          (abort_i),
      .bag_valid_i      (bag_valid_i),
      .bag_ready_o      (bag_ready),
      .bag_i            (bag_i),
      .fetch_valid_o    (fetch_valid),
      .fetch_ready_i    (fetch_ready_i),
      .fetch_o          (fetch),
      .ready_valid_i    (ready_valid_i),
      .ready_ready_o    (ready_ready),
      .ready_win_i      (ready_win_i),
      .grant_valid_o    (grant_valid),
      .grant_ready_i    (grant_ready_i),
      .grant_o          (grant),
      .adm_valid_o      (adm_valid),
      .adm_ready_i      (adm_ready_i),
      .adm_o            (adm),
      .skip_valid_o     (skip_valid),
      .skip_ready_i     (skip_ready_i),
      .skip_win_o       (skip_win),
      .win_free_i       (win_free_i),
      .blocks_freed_i   (blocks_freed_i),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_i      (slot_free_i),
      .line_done_i      (line_done_i),
      .stop_valid_i     (stop_valid_i),
      .stop_i           (stop_i),
      .issued_valid_i   (issued_valid_i),
      .issued_reducer_i (issued_reducer_i),
      .issued_slot_i    (issued_slot_i)
  );

  cur_split_credit_props #(
      .Cfg(CfgFormal)
  ) u_props (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_table_i      (job_table_i),
      .abort_i          (abort_i),
      .bag_valid_i      (bag_valid_i),
      .bag_ready_o      (bag_ready),
      .bag_i            (bag_i),
      .fetch_valid_o    (fetch_valid),
      .fetch_ready_i    (fetch_ready_i),
      .fetch_o          (fetch),
      .ready_valid_i    (ready_valid_i),
      .ready_ready_o    (ready_ready),
      .ready_win_i      (ready_win_i),
      .grant_valid_o    (grant_valid),
      .grant_ready_i    (grant_ready_i),
      .grant_o          (grant),
      .adm_valid_o      (adm_valid),
      .adm_ready_i      (adm_ready_i),
      .adm_o            (adm),
      .skip_valid_o     (skip_valid),
      .skip_ready_i     (skip_ready_i),
      .skip_win_o       (skip_win),
      .win_free_i       (win_free_i),
      .blocks_freed_i   (blocks_freed_i),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_i      (slot_free_i),
      .line_done_i      (line_done_i),
      .stop_valid_i     (stop_valid_i),
      .stop_i           (stop_i),
      .issued_valid_i   (issued_valid_i),
      .issued_reducer_i (issued_reducer_i),
      .issued_slot_i    (issued_slot_i)
  );

endmodule
`endif
