// Curassow-SLS registers, rings and job table

module cur_regs #(
    parameter cur_pkg::cfg_t Cfg       = cur_pkg::CfgDefault,
    parameter type           apb_req_t = cur_pkg::apb_req_t,
    parameter type           apb_rsp_t = cur_pkg::apb_rsp_t
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  apb_req_t                                  apb_req_i,
    output apb_rsp_t                                  apb_rsp_o,
    output logic                                      desc_rd_valid_o,
    input  logic                                      desc_rd_ready_i,
    output cur_pkg::desc_rd_t                         desc_rd_o,
    input  logic                                      desc_beat_valid_i,
    output logic                                      desc_beat_ready_o,
    input  cur_pkg::desc_beat_t                       desc_beat_i,
    output logic                                      cpl_wr_valid_o,
    input  logic                                      cpl_wr_ready_i,
    output cur_pkg::cpl_wr_t                          cpl_wr_o,
    input  logic                                      cpl_resp_valid_i,
    input  logic                                      cpl_resp_err_i,
    output cur_pkg::job_t        [      Cfg.jobs-1:0] job_table_o,
    output logic                                      job_start_valid_o,
    input  logic                                      job_start_ready_i,
    output logic                 [ cur_pkg::JobW-1:0] job_start_o,
    output logic                 [      Cfg.jobs-1:0] abort_o,
    input  logic                                      done_valid_i,
    output logic                                      done_ready_o,
    input  cur_pkg::done_t                            done_i,
    output logic                 [cur_pkg::Rings-1:0] irq_o,
    output cur_pkg::cache_ctrl_t                      cache_ctrl_o,
    output cur_pkg::cache_cmd_t                       cache_cmd_o,
    input  cur_pkg::cache_cnt_t  [     Cfg.ports-1:0] cache_cnt_i
);

  import cur_pkg::*;

  localparam int unsigned Jobs = Cfg.jobs;
  localparam int unsigned BeatW = $clog2(DescBeats);
  localparam int unsigned DescW = DescBeats * IdxDataW;
  localparam int unsigned PtrW = $clog2(Jobs);
  localparam int unsigned Slots = 1 << PtrW;

  typedef enum logic [2:0] {
    SlotFree,
    SlotFetch,
    SlotDecoded,
    SlotRunning,
    SlotFinished
  } slot_state_e;

  // Per-slot fields read through the slot pointers
  typedef struct packed {
    slot_state_e         state;
    logic [RingW-1:0]    ring;
    logic [DescIdxW-1:0] desc_index;
    status_e             verdict;
    logic                aborted;
    logic                backward;
    logic                invalidate;
    logic                irq_en;
    status_e             fin_status;
    logic                fin_zeroed;
    logic [BagW-1:0]     fin_bags;
    logic [BagW-1:0]     fin_bag;
    logic [31:0]         fin_pos;
  } slot_view_t;

  typedef enum logic [1:0] {
    FetchIdle,
    FetchAddLow,
    FetchAddHigh,
    FetchIssue
  } fetch_state_e;

  typedef enum logic [2:0] {
    CplIdle,
    CplAddLow,
    CplAddHigh,
    CplWrite,
    CplWait
  } cpl_state_e;

  // Keep only the descriptor fields the build uses
  function automatic desc_t desc_keep();
    desc_t keep;
    keep              = '0;
    keep.table_base   = '1;
    keep.row_count    = '1;
    keep.row_stride   = '1;
    keep.dim          = '1;
    keep.row_fmt      = '1;
    keep.offset64     = 1'b1;
    keep.index64      = 1'b1;
    keep.weights_en   = 1'b1;
    keep.pad_en       = 1'b1;
    keep.pool         = '1;
    keep.out_fmt      = '1;
    keep.log2_chunk   = '1;
    keep.bounds_abort = 1'b1;
    keep.op           = '1;
    keep.irq_en       = 1'b1;
    keep.bag_count    = '1;
    keep.pad_index    = '1;
    keep.offsets_addr = '1;
    keep.indices_addr = '1;
    keep.weights_addr = '1;
    if (Cfg.training) begin
      keep.out_base    = '1;
      keep.out_stride  = '1;
      keep.adagrad     = 1'b1;
      keep.table_bf16  = 1'b1;
      keep.grad_base   = '1;
      keep.grad_stride = '1;
      keep.lr          = '1;
      keep.eps         = '1;
      keep.state_base  = '1;
    end
    keep.cache_no_alloc   = 1'b1;
    keep.cache_invalidate = 1'b1;
    return keep;
  endfunction

  localparam desc_t DescKeep = desc_keep();

  function automatic logic [PtrW-1:0] slot_next(logic [PtrW-1:0] slot);
    return (slot == PtrW'(Jobs - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Open the ports one cycle after reset
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Register file
  logic     [   Rings-1:0]               ring_ready;
  logic     [   Rings-1:0][   AddrW-1:0] desc_base;
  logic     [   Rings-1:0][DescIdxW-1:0] desc_head;
  logic     [   Rings-1:0][   AddrW-1:0] cpl_base;
  logic     [   Rings-1:0][DescIdxW-1:0] cpl_tail;
  logic     [   Rings-1:0]               ring_abort;
  logic     [   Rings-1:0]               ring_busy_q;
  logic                                  pick;
  logic     [   RingW-1:0]               pick_ring;
  logic                                  desc_err_valid;
  logic     [   RingW-1:0]               desc_err_ring;
  logic     [DescIdxW-1:0]               desc_err_index;
  logic                                  record_valid;
  logic                                  record_irq_q;
  logic     [   RingW-1:0]               cpl_ring_q;
  cpl_rec_t                              record_q;
  logic                                  start_invalidate;

  cur_regs_file #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_file (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .apb_req_i         (apb_req_i),
      .apb_rsp_o         (apb_rsp_o),
      .ring_ready_o      (ring_ready),
      .desc_base_o       (desc_base),
      .desc_head_o       (desc_head),
      .cpl_base_o        (cpl_base),
      .cpl_tail_o        (cpl_tail),
      .abort_o           (ring_abort),
      .ring_busy_i       (ring_busy_q),
      .fetch_valid_i     (pick),
      .fetch_ring_i      (pick_ring),
      .desc_err_valid_i  (desc_err_valid),
      .desc_err_ring_i   (desc_err_ring),
      .desc_err_index_i  (desc_err_index),
      .record_valid_i    (record_valid),
      .record_ring_i     (cpl_ring_q),
      .record_err_i      (cpl_resp_err_i),
      .record_irq_i      (record_irq_q),
      .record_i          (record_q),
      .irq_o             (irq_o),
      .cache_ctrl_o      (cache_ctrl_o),
      .cache_cmd_o       (cache_cmd_o),
      .cache_cnt_i       (cache_cnt_i),
      .start_invalidate_i(start_invalidate)
  );

  // Hold job slots, allocated and freed in admission order
  slot_state_e                               state_q     [ Jobs];
  logic        [    RingW-1:0]               job_ring_q  [ Jobs];
  logic        [ DescIdxW-1:0]               desc_index_q[ Jobs];
  logic        [DescBeats-1:0][IdxDataW-1:0] desc_q      [ Jobs];
  status_e                                   verdict_q   [ Jobs];
  logic                                      abort_q     [ Jobs];
  status_e                                   fin_status_q[ Jobs];
  logic                                      fin_zeroed_q[ Jobs];
  logic        [     BagW-1:0]               fin_bags_q  [ Jobs];
  logic        [     BagW-1:0]               fin_bag_q   [ Jobs];
  logic        [         31:0]               fin_pos_q   [ Jobs];
  logic        [     PtrW-1:0]               alloc_ptr_q;
  logic        [     PtrW-1:0]               fill_ptr_q;
  logic        [     PtrW-1:0]               start_ptr_q;
  logic        [     PtrW-1:0]               cpl_ptr_q;
  slot_view_t                                slot_view   [Slots];

  for (genvar j = 0; j < Jobs; j++) begin : g_table
    assign job_table_o[j].ring       = job_ring_q[j];
    assign job_table_o[j].desc_index = desc_index_q[j];
    assign job_table_o[j].desc       = desc_t'(DescW'(desc_q[j])) & DescKeep;
    assign abort_o[j]                = abort_q[j] && (state_q[j] == SlotRunning);
  end

  // Read slots through a table of 2^PtrW entries, so no pointer value can pass its end
  for (genvar j = 0; j < Slots; j++) begin : g_view
    if (j < Jobs) begin : g_slot
      assign slot_view[j].state      = state_q[j];
      assign slot_view[j].ring       = job_ring_q[j];
      assign slot_view[j].desc_index = desc_index_q[j];
      assign slot_view[j].verdict    = verdict_q[j];
      assign slot_view[j].aborted    = abort_q[j];
      assign slot_view[j].backward   = job_table_o[j].desc.op == OpBackward;
      assign slot_view[j].invalidate = job_table_o[j].desc.cache_invalidate;
      assign slot_view[j].irq_en     = job_table_o[j].desc.irq_en;
      assign slot_view[j].fin_status = fin_status_q[j];
      assign slot_view[j].fin_zeroed = fin_zeroed_q[j];
      assign slot_view[j].fin_bags   = fin_bags_q[j];
      assign slot_view[j].fin_bag    = fin_bag_q[j];
      assign slot_view[j].fin_pos    = fin_pos_q[j];
    end else begin : g_pad
      assign slot_view[j] = '0;
    end
  end

  // Pick a ring and form the descriptor address
  fetch_state_e                fetch_state_q;
  logic         [   RingW-1:0] fetch_ring_q;
  logic         [DescIdxW-1:0] fetch_head_q;
  logic         [        32:0] fetch_low_q;
  logic                        desc_rd_valid_q;
  desc_rd_t                    desc_rd_q;
  logic         [   Rings-1:0] arb_grant;
  logic                        slot_free;

  assign slot_free = (slot_view[alloc_ptr_q].state == SlotFree);
  assign pick      = (fetch_state_q == FetchIdle) && slot_free && (ring_ready != '0);

  cur_rr_arb #(
      .N(Rings)
  ) u_ring_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ring_ready & {Rings{(fetch_state_q == FetchIdle) && slot_free}}),
      .advance_i(pick),
      .grant_o  (arb_grant),
      .index_o  (pick_ring)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_state_q   <= FetchIdle;
      fetch_ring_q    <= '0;
      fetch_head_q    <= '0;
      fetch_low_q     <= '0;
      desc_rd_valid_q <= 1'b0;
      desc_rd_q       <= '0;
    end else begin
      unique case (fetch_state_q)
        FetchIdle: begin
          if (pick) begin
            fetch_ring_q  <= pick_ring;
            fetch_head_q  <= desc_head[pick_ring];
            fetch_state_q <= FetchAddLow;
          end
        end
        FetchAddLow: begin
          fetch_low_q   <= {1'b0, desc_base[fetch_ring_q][31:0]} + {10'b0, fetch_head_q, 7'b0};
          fetch_state_q <= FetchAddHigh;
        end
        FetchAddHigh: begin
          desc_rd_q.ring <= fetch_ring_q;
          desc_rd_q.addr <= {
            desc_base[fetch_ring_q][63:32] + 32'(fetch_low_q[32]), fetch_low_q[31:0]
          };
          desc_rd_valid_q <= 1'b1;
          fetch_state_q <= FetchIssue;
        end
        default: begin
          if (desc_rd_ready_i) begin
            desc_rd_valid_q <= 1'b0;
            fetch_state_q   <= FetchIdle;
          end
        end
      endcase
    end
  end

  assign desc_rd_valid_o = desc_rd_valid_q;
  assign desc_rd_o       = desc_rd_q;

  // Check descriptor beats as they arrive
  logic                desc_beat;
  logic                desc_last;
  logic    [BeatW-1:0] beat_q;
  logic                beat_err_q;
  logic                desc_err_q;
  logic                offset64_q;
  logic                index64_q;
  logic                weights_en_q;
  logic                backward_q;
  logic                adagrad_q;
  // verilator lint_off UNUSEDSIGNAL
  // Only the checked fields of the repeated beat are read
  desc_t               beat_view;
  // verilator lint_on UNUSEDSIGNAL
  logic                beat_err;
  logic                beat_desc_err;
  status_e             verdict;

  assign desc_beat_ready_o = live_q;
  assign desc_beat         = desc_beat_valid_i && live_q;
  assign desc_last         = desc_beat && (beat_q == BeatW'(DescBeats - 1));
  assign beat_err          = beat_err_q || desc_beat_i.err;

  // Repeat the beat across the descriptor so each beat lands on its own fields
  assign beat_view         = desc_t'({DescBeats{desc_beat_i.data}});

  always_comb begin
    beat_desc_err = 1'b0;
    unique case (beat_q)
      BeatW'(1): begin
        beat_desc_err = (beat_view.dim == '0) || (beat_view.dim > DimW'(MaxDim))
            || (beat_view.log2_chunk < Log2ChunkW'(MinLog2Chunk))
            || (beat_view.log2_chunk > Log2ChunkW'(MaxLog2Chunk))
            || (beat_view.row_fmt > RowE5m2)
            || (beat_view.pool == PoolWeighted && !beat_view.weights_en)
            || (beat_view.out_fmt == 2'd3) || beat_view.op[1]
            || (beat_view.op == OpBackward && !Cfg.training)
            || (beat_view.op == OpBackward && beat_view.pool == PoolMax);
      end
      BeatW'(2): begin
        beat_desc_err = (offset64_q ? (beat_view.offsets_addr[2:0] != '0)
                                    : (beat_view.offsets_addr[1:0] != '0))
            || (index64_q ? (beat_view.indices_addr[2:0] != '0)
                          : (beat_view.indices_addr[1:0] != '0));
      end
      BeatW'(3): begin
        beat_desc_err = weights_en_q && (beat_view.weights_addr[1:0] != '0);
      end
      BeatW'(6): begin
        beat_desc_err = Cfg.training && backward_q && adagrad_q
            && (beat_view.state_base[1:0] != '0);
      end
      default: ;
    endcase
  end

  always_comb begin
    if (beat_err) begin
      verdict = StatusReadError;
    end else if (desc_err_q) begin
      verdict = StatusDescError;
    end else begin
      verdict = StatusOk;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q       <= '0;
      beat_err_q   <= 1'b0;
      desc_err_q   <= 1'b0;
      offset64_q   <= 1'b0;
      index64_q    <= 1'b0;
      weights_en_q <= 1'b0;
      backward_q   <= 1'b0;
      adagrad_q    <= 1'b0;
    end else if (desc_beat) begin
      beat_q <= beat_q + 1'b1;
      if (desc_last) begin
        beat_err_q <= 1'b0;
        desc_err_q <= 1'b0;
      end else begin
        beat_err_q <= beat_err;
        desc_err_q <= desc_err_q || beat_desc_err;
      end
      if (beat_q == BeatW'(1)) begin
        offset64_q   <= beat_view.offset64;
        index64_q    <= beat_view.index64;
        weights_en_q <= beat_view.weights_en;
        backward_q   <= beat_view.op == OpBackward;
      end
      if (beat_q == BeatW'(4)) begin
        adagrad_q <= beat_view.adagrad;
      end
    end
  end

  // Halt the ring of a failed descriptor read
  assign desc_err_valid = desc_last && beat_err;
  assign desc_err_ring  = slot_view[fill_ptr_q].ring;
  assign desc_err_index = slot_view[fill_ptr_q].desc_index;

  // Start jobs in admission order, or finish them here
  logic               start_pending;
  logic               start_run;
  logic               start_take;
  logic               start_hold;
  logic               job_in_flight;
  logic               backward_in_flight;
  logic               job_start_valid_q;
  logic    [PtrW-1:0] job_start_q;
  status_e            local_status;
  logic               invalidate_wait;
  logic               invalidated_q;

  assign start_pending = (slot_view[start_ptr_q].state == SlotDecoded);
  assign start_run = (slot_view[start_ptr_q].verdict == StatusOk) && !slot_view[start_ptr_q].aborted;
  assign start_take = start_pending
      && (!start_run || (!start_hold && (!job_start_valid_q || job_start_ready_i)));

  // Run a backward job alone, so every job sees the table as the jobs before it left it
  always_comb begin
    job_in_flight      = 1'b0;
    backward_in_flight = 1'b0;
    for (int j = 0; j < Jobs; j++) begin
      if (state_q[j] == SlotRunning) begin
        job_in_flight      = 1'b1;
        backward_in_flight = backward_in_flight || slot_view[j].backward;
      end
    end
  end

  // Invalidate the caches for a job that asks, once every earlier job has completed, and start
  // it a cycle later
  assign invalidate_wait  = slot_view[start_ptr_q].invalidate && !invalidated_q;
  assign start_invalidate = start_pending && start_run && invalidate_wait && !job_in_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      invalidated_q <= 1'b0;
    end else if (start_take) begin
      invalidated_q <= 1'b0;
    end else if (start_invalidate) begin
      invalidated_q <= 1'b1;
    end
  end

  assign start_hold = invalidate_wait || (Cfg.training
      && (backward_in_flight || (slot_view[start_ptr_q].backward && job_in_flight)));
  assign local_status  = (slot_view[start_ptr_q].verdict != StatusOk) ?
      slot_view[start_ptr_q].verdict : StatusAborted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_start_valid_q <= 1'b0;
      job_start_q       <= '0;
    end else if (start_take && start_run) begin
      job_start_valid_q <= 1'b1;
      job_start_q       <= start_ptr_q;
    end else if (job_start_ready_i) begin
      job_start_valid_q <= 1'b0;
    end
  end

  assign job_start_valid_o = job_start_valid_q;
  assign job_start_o       = JobW'(job_start_q);

  // Accept every pipeline completion
  logic done_take;

  assign done_ready_o = live_q;
  assign done_take    = done_valid_i && live_q;

  // Write completion records one at a time, in admission order
  cpl_state_e        cpl_state_q;
  logic       [32:0] cpl_low_q;
  logic              cpl_wr_valid_q;
  cpl_wr_t           cpl_wr_q;
  logic              cpl_skip;
  logic              cpl_free;
  cpl_rec_t          record;

  // Take the pipeline's outcome as it is, since an aborted job whose bags had all started ends
  // with its own status
  always_comb begin
    record              = '0;
    record.desc_index   = slot_view[cpl_ptr_q].desc_index;
    record.zeroed       = slot_view[cpl_ptr_q].fin_zeroed;
    record.bags_emitted = slot_view[cpl_ptr_q].fin_bags;
    record.status       = slot_view[cpl_ptr_q].fin_status;
    record.error_bag    = slot_view[cpl_ptr_q].fin_bag;
    record.error_pos    = slot_view[cpl_ptr_q].fin_pos;
  end

  // Drop the slot of a failed descriptor read without a record
  assign cpl_skip = (cpl_state_q == CplIdle) && (slot_view[cpl_ptr_q].state == SlotFinished)
      && (slot_view[cpl_ptr_q].verdict == StatusReadError);
  assign record_valid = (cpl_state_q == CplWait) && cpl_resp_valid_i;
  assign cpl_free = record_valid || cpl_skip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_state_q    <= CplIdle;
      cpl_ring_q     <= '0;
      cpl_low_q      <= '0;
      cpl_wr_valid_q <= 1'b0;
      cpl_wr_q       <= '0;
      record_q       <= '0;
      record_irq_q   <= 1'b0;
    end else begin
      unique case (cpl_state_q)
        CplIdle: begin
          if ((slot_view[cpl_ptr_q].state == SlotFinished) && !cpl_skip) begin
            cpl_ring_q   <= slot_view[cpl_ptr_q].ring;
            record_q     <= record;
            record_irq_q <= slot_view[cpl_ptr_q].irq_en;
            cpl_state_q  <= CplAddLow;
          end
        end
        CplAddLow: begin
          cpl_low_q   <= {1'b0, cpl_base[cpl_ring_q][31:0]} + {13'b0, cpl_tail[cpl_ring_q], 4'b0};
          cpl_state_q <= CplAddHigh;
        end
        CplAddHigh: begin
          cpl_wr_q.addr  <= {cpl_base[cpl_ring_q][63:32] + 32'(cpl_low_q[32]), cpl_low_q[31:0]};
          cpl_wr_q.rec   <= record_q;
          cpl_wr_valid_q <= 1'b1;
          cpl_state_q    <= CplWrite;
        end
        CplWrite: begin
          if (cpl_wr_ready_i) begin
            cpl_wr_valid_q <= 1'b0;
            cpl_state_q    <= CplWait;
          end
        end
        default: begin
          if (cpl_resp_valid_i) begin
            cpl_state_q <= CplIdle;
          end
        end
      endcase
    end
  end

  assign cpl_wr_valid_o = cpl_wr_valid_q;
  assign cpl_wr_o       = cpl_wr_q;

  // Advance slot pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      fill_ptr_q  <= '0;
      start_ptr_q <= '0;
      cpl_ptr_q   <= '0;
    end else begin
      if (pick) begin
        alloc_ptr_q <= slot_next(alloc_ptr_q);
      end
      if (desc_last) begin
        fill_ptr_q <= slot_next(fill_ptr_q);
      end
      if (start_take) begin
        start_ptr_q <= slot_next(start_ptr_q);
      end
      if (cpl_free) begin
        cpl_ptr_q <= slot_next(cpl_ptr_q);
      end
    end
  end

  // Step slot state; each stage touches only slots in its own state
  for (genvar j = 0; j < Jobs; j++) begin : g_slot
    logic allocate;
    logic fill;
    logic start;
    logic finish;
    logic release_slot;
    logic abort;

    assign allocate     = pick && (alloc_ptr_q == PtrW'(j));
    assign fill         = desc_last && (fill_ptr_q == PtrW'(j));
    assign start        = start_take && (start_ptr_q == PtrW'(j));
    assign finish       = done_take && (done_i.job == JobW'(j));
    assign release_slot = cpl_free && (cpl_ptr_q == PtrW'(j));
    assign abort        = (state_q[j] != SlotFree) && ring_abort[job_ring_q[j]];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[j]   <= SlotFree;
        abort_q[j]   <= 1'b0;
        verdict_q[j] <= StatusOk;
      end else begin
        if (allocate) begin
          state_q[j] <= SlotFetch;
        end
        if (fill) begin
          state_q[j]   <= SlotDecoded;
          verdict_q[j] <= verdict;
        end
        if (start) begin
          state_q[j] <= start_run ? SlotRunning : SlotFinished;
        end
        if (finish) begin
          state_q[j] <= SlotFinished;
        end
        if (abort) begin
          abort_q[j] <= 1'b1;
        end
        if (release_slot) begin
          state_q[j] <= SlotFree;
          abort_q[j] <= 1'b0;
        end
      end
    end

    // Store slot data
    always_ff @(posedge clk_i) begin
      if (desc_beat && (fill_ptr_q == PtrW'(j))) begin
        desc_q[j][beat_q] <= desc_beat_i.data;
      end
      if (allocate) begin
        job_ring_q[j]   <= pick_ring;
        desc_index_q[j] <= desc_head[pick_ring];
      end
      if (start && !start_run) begin
        fin_status_q[j] <= local_status;
        fin_zeroed_q[j] <= 1'b0;
        fin_bags_q[j]   <= '0;
        fin_bag_q[j]    <= '0;
        fin_pos_q[j]    <= '0;
      end
      if (finish) begin
        fin_status_q[j] <= done_i.status;
        fin_zeroed_q[j] <= done_i.zeroed;
        fin_bags_q[j]   <= done_i.bags;
        fin_bag_q[j]    <= done_i.error_bag;
        fin_pos_q[j]    <= done_i.error_pos;
      end
    end
  end

  // Flag rings with jobs in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_busy_q <= '0;
    end else begin
      ring_busy_q <= '0;
      for (int j = 0; j < Jobs; j++) begin
        if (state_q[j] != SlotFree) begin
          ring_busy_q[job_ring_q[j]] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Find the oldest job the pipeline still owes a done
  logic [JobW-1:0] oldest_running;
  logic            any_running;

  always_comb begin
    oldest_running = '0;
    any_running    = 1'b0;
    for (int k = Jobs - 1; k >= 0; k--) begin
      if (state_q[(32'(cpl_ptr_q)+k)%Jobs] == SlotRunning) begin
        oldest_running = JobW'((32'(cpl_ptr_q) + k) % Jobs);
        any_running    = 1'b1;
      end
    end
  end

  a_pick_one_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick |-> $onehot(
      arb_grant
  ) && arb_grant[pick_ring]);

  // Keep ports closed in reset
  a_beat_not_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !desc_beat_ready_o && !done_ready_o);
  a_no_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !desc_rd_valid_o && !cpl_wr_valid_o
      && !job_start_valid_o);

  // Hold handshake payloads
  a_desc_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_rd_valid_o && !desc_rd_ready_i |=> desc_rd_valid_o && $stable(
      desc_rd_o
  ));
  a_cpl_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_wr_valid_o && !cpl_wr_ready_i |=> cpl_wr_valid_o && $stable(
      cpl_wr_o
  ));
  a_job_start_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_start_valid_o && !job_start_ready_i |=> job_start_valid_o && $stable(
      job_start_o
  ));
  a_desc_rd_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_rd_valid_o |-> desc_rd_o.addr[6:0] == '0);
  a_cpl_wr_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_wr_valid_o |-> cpl_wr_o.addr[3:0] == '0);

  // Expect beats only for a fetching slot, last on the eighth
  a_beat_for_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_beat_valid_i |-> state_q[fill_ptr_q] == SlotFetch);
  a_beat_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_beat_valid_i |-> desc_beat_i.last == (beat_q == BeatW'(DescBeats - 1)));
  a_cpl_resp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cpl_resp_valid_i |-> cpl_state_q == CplWait);

  // Take slots in order and only when free
  a_pick_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick |-> state_q[alloc_ptr_q] == SlotFree);
  a_start_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_start_valid_o |-> state_q[job_start_q] == SlotRunning);

  // Check busy slots run from the completion pointer in stage order
  logic slot_order_ok;

  always_comb begin
    logic [2:0] stage;
    logic       seen_free;
    slot_order_ok = 1'b1;
    stage         = 3'd0;
    seen_free     = 1'b0;
    for (int k = 0; k < Jobs; k++) begin
      slot_state_e s;
      logic [2:0] rank;
      s = state_q[(32'(cpl_ptr_q)+k)%Jobs];
      unique case (s)
        SlotRunning, SlotFinished: rank = 3'd0;
        SlotDecoded: rank = 3'd1;
        SlotFetch: rank = 3'd2;
        default: rank = 3'd3;
      endcase
      if (rank < stage || (seen_free && s != SlotFree)) slot_order_ok = 1'b0;
      if (s == SlotFree) seen_free = 1'b1;
      stage = rank;
    end
  end

  a_slot_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_order_ok);
  a_alloc_after_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[alloc_ptr_q] == SlotFree && alloc_ptr_q != cpl_ptr_q
      |-> state_q[cpl_ptr_q] != SlotFree);

  // Expect done for the oldest running job only
  a_done_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_i |-> any_running && done_i.job == oldest_running);

  // Check records of one ring follow its descriptor order
  logic [Rings-1:0]               record_seen_q;
  logic [Rings-1:0][DescIdxW-1:0] record_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_seen_q <= '0;
      record_last_q <= '0;
    end else begin
      for (int r = 0; r < Rings; r++) begin
        if (u_file.resized[r]) begin
          record_seen_q[r] <= 1'b0;
        end else if (record_valid && cpl_ring_q == RingW'(r)) begin
          record_seen_q[r] <= 1'b1;
          record_last_q[r] <= record_q.desc_index;
        end else if (cpl_skip && job_ring_q[cpl_ptr_q] == RingW'(r)) begin
          record_seen_q[r] <= 1'b1;
          record_last_q[r] <= desc_index_q[cpl_ptr_q];
        end
      end
    end
  end

  a_record_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_seen_q[cpl_ring_q] && u_file.desc_size_q[cpl_ring_q] != '0
      |-> record_q.desc_index == DescIdxW'((32'(record_last_q[cpl_ring_q]) + 1)
          % 32'(u_file.desc_size_q[cpl_ring_q])));

  // Run a backward job with no other job beside it
  logic [Jobs-1:0] running;
  logic [Jobs-1:0] running_backward;

  for (genvar j = 0; j < Jobs; j++) begin : g_running
    assign running[j]          = state_q[j] == SlotRunning;
    assign running_backward[j] = running[j] && slot_view[j].backward;
  end

  // Count started jobs not yet done, and note each invalidate pulse since the last start
  logic [JobW:0] unfinished_q;
  logic          pulse_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unfinished_q <= '0;
      pulse_seen_q <= 1'b0;
    end else begin
      unfinished_q <= unfinished_q + (JobW + 1)'(start_take && start_run) - (JobW + 1)'(done_take);
      if (start_take) begin
        pulse_seen_q <= 1'b0;
      end else if (cache_cmd_o.invalidate) begin
        pulse_seen_q <= 1'b1;
      end
    end
  end

  // Invalidate before start with every earlier job done, and start only after the pulse
  a_invalidate_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_invalidate |-> unfinished_q == '0);
  a_invalidate_before_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_take && start_run && slot_view[start_ptr_q].invalidate
      |-> unfinished_q == '0 && (pulse_seen_q || cache_cmd_o.invalidate));

  a_backward_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_backward != '0 |-> $onehot(
      running
  ));

  for (genvar j = 0; j < Jobs; j++) begin : g_slot_checks
    logic held;
    logic held_q;
    job_t entry;
    job_t entry_q;

    assign held  = (state_q[j] == SlotDecoded) || (state_q[j] == SlotRunning)
        || (state_q[j] == SlotFinished);
    assign entry = job_table_o[j];

    // Keep the previous entry in flops. Verilator 5.052 resolves $past of a signal declared in a
    // generate-for block to the copy in the first block: with `logic [7:0] e; assign e = 8'(j);`
    // in each block, `assert property (@(posedge clk) e == $past(e))` fails in every block but 0.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q  <= 1'b0;
        entry_q <= '0;
      end else begin
        held_q  <= held;
        entry_q <= entry;
      end
    end

    a_table_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held && held_q |-> entry == entry_q);
    a_free_not_aborted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) state_q[j] == SlotFree |-> !abort_q[j]);
  end
`endif

endmodule
