// Update unit job control

module cur_update_ctl_job #(
    parameter cur_pkg::cfg_t Cfg = cur_pkg::CfgTraining
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  cur_pkg::job_t             [                 Cfg.jobs-1:0] job_table_i,
    input  logic                      [            cur_pkg::JobW-1:0] job_i,
    output logic                                                      weighted_o,
    output logic                                                      bf16_o,
    output logic                      [            cur_pkg::DimW-1:0] dim_o,
    output logic                      [             cur_pkg::FpW-1:0] lr_o,
    output logic                      [             cur_pkg::FpW-1:0] eps_o,
    output logic                                                      halt_o,
    output logic                                                      finish_o,
    input  logic                                                      front_stop_valid_i,
    input  cur_pkg::status_e                                          front_stop_status_i,
    input  logic                      [            cur_pkg::BagW-1:0] front_stop_bag_i,
    input  logic                      [                         31:0] front_stop_pos_i,
    input  logic                                                      front_stop_halt_i,
    input  logic                                                      end_i,
    input  cur_pkg::status_e                                          end_status_i,
    input  logic                      [            cur_pkg::BagW-1:0] end_bag_i,
    input  logic                                                      zeroed_i,
    input  logic                                                      quiet_i,
    input  logic                                                      new_valid_i,
    output logic                                                      used_valid_o,
    output logic                      [cur_update_pkg::GradSlotW-1:0] used_handle_o,
    input  logic                                                      claim_valid_i,
    output logic                                                      claim_ready_o,
    input  logic                      [            cur_pkg::HazW-1:0] claim_entry_i,
    input  cur_update_pkg::claim_t                                    claim_i,
    input  logic                                                      table_idle_i,
    output logic                                                      release_valid_o,
    output logic                      [            cur_pkg::HazW-1:0] release_entry_o,
    output logic                                                      issue_valid_o,
    input  logic                                                      issue_room_i,
    output logic                      [            cur_pkg::HazW-1:0] issue_entry_o,
    output logic                      [cur_update_pkg::GradSlotW-1:0] issue_handle_o,
    output logic                      [cur_update_pkg::GradSlotW-1:0] issue_slot_o,
    output logic                      [             cur_pkg::FpW-1:0] issue_scale_o,
    output logic                      [           cur_pkg::AddrW-1:0] row_addr_o,
    output logic                      [           cur_pkg::AddrW-1:0] state_addr_o,
    output logic                                                      state_beat_o,
    output logic                      [             cur_pkg::FpW-1:0] state_beat_value_o,
    output logic                                                      state_beat_err_o,
    input  logic                                                      sum_req_valid_i,
    output logic                                                      sum_req_valid_o,
    input  logic                                                      pend_pop_i,
    input  logic                                                      flush_ready_i,
    output logic                                                      flush_o,
    input  logic                      [            cur_pkg::HazW-1:0] flush_entry_i,
    input  logic                                                      rate_valid_i,
    input  logic                      [            cur_pkg::HazW-1:0] rate_entry_i,
    input  logic                      [           cur_pkg::AddrW-1:0] rate_row_addr_i,
    input  logic                      [cur_update_pkg::GradSlotW-1:0] rate_slot_i,
    input  logic                      [             cur_pkg::FpW-1:0] rate_scale_i,
    input  logic                      [             cur_pkg::FpW-1:0] rate_i,
    output logic                                                      rate_pop_o,
    input  logic                      [            cur_pkg::HazW-1:0] wstate_entry_i,
    input  logic                                                      adagrad_busy_i,
    output logic                                                      row_push_o,
    input  logic                                                      row_room_i,
    output cur_update_pkg::row_item_t                                 row_o,
    input  logic                                                      row_valid_i,
    input  logic                      [            cur_pkg::HazW-1:0] row_entry_i,
    input  logic                                                      row_pop_i,
    output logic                                                      row_drop_o,
    input  logic                                                      piece_i,
    input  logic                                                      rd_valid_i,
    input  logic                                                      port_r_valid_i,
    input  logic                                                      port_r_ready_i,
    input  logic                                                      port_r_error_i,
    input  logic                                                      beat_valid_i,
    output logic                                                      beat_ready_o,
    // Only the slot, status, offset and window of a beat are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cur_pkg::beat_t                                            beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      [        cur_pkg::RowDataW-1:0] beat_data_i,
    output logic                                                      grad_beat_valid_o,
    input  logic                                                      grad_beat_ready_i,
    output logic                                                      row_beat_valid_o,
    input  logic                                                      row_beat_ready_i,
    input  logic                                                      ctx_valid_i,
    input  logic                                                      rdone_valid_i,
    input  cur_update_pkg::rdone_t                                    rdone_i,
    input  logic                      [            cur_pkg::HazW-1:0] swallow_entry_i,
    input  logic                                                      swallow_ready_i,
    output logic                                                      swallow_o,
    input  logic                                                      drop_ready_i,
    output logic                                                      drop_o,
    input  logic                                                      writes_busy_i,
    input  logic                                                      wresp_valid_i,
    input  cur_pkg::wresp_t                                           wresp_i,
    output logic                                                      done_valid_o,
    input  logic                                                      done_ready_i,
    output cur_pkg::done_t                                            done_o
);

  import cur_pkg::*;
  import cur_update_pkg::*;

  localparam int unsigned JobIdxW = $clog2(Cfg.jobs);
  localparam int unsigned Entries = HazardEntries;
  localparam int unsigned HandleW = GradSlotW;
  localparam int unsigned Depth = 128;
  localparam int unsigned CreditW = $clog2(Depth + 1);
  localparam int unsigned Stages = 6;
  localparam int unsigned RowsW = 16;

  // Job fields; the descriptor is read in part
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  adagrad;

  assign desc       = job_table_i[JobIdxW'(job_i)].desc;
  assign adagrad    = desc.adagrad;
  assign weighted_o = (desc.pool == PoolWeighted);
  assign bf16_o     = desc.table_bf16;
  assign dim_o      = desc.dim;
  assign lr_o       = desc.lr;
  assign eps_o      = desc.eps;

  // Earliest failing position and halt
  logic               stop_q;
  status_e            stop_status_q;
  logic    [BagW-1:0] stop_bag_q;
  logic    [    31:0] stop_pos_q;
  logic               halt_q;
  logic               complete;

  assign halt_o = halt_q;

  // Bag handle of each entry, for gradient use
  logic [Entries-1:0][HandleW-1:0] owner_handle_q;

  // Credits of the row queue (SGD) or the pending queue (Adagrad)
  logic [CreditW-1:0]              issue_credit_q;
  logic                            issue_pop;
  logic                            claim_take;
  logic                            claim_drop;
  logic                            drain_claim;

  assign claim_take    = claim_valid_i && !halt_q && (issue_credit_q < CreditW'(Depth));
  assign claim_drop    = claim_valid_i && halt_q && drain_claim;
  assign claim_ready_o = claim_take || claim_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_credit_q <= '0;
    end else begin
      issue_credit_q <= issue_credit_q + CreditW'(claim_take) - CreditW'(issue_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (claim_take) begin
      owner_handle_q[claim_entry_i] <= claim_i.handle;
    end
  end

  // Compute row and state addresses. The row multiply takes 16x8 partial products, then 16x16
  // products, then the cross terms beside the table base added to the outer products. The stride
  // and both bases are taken from the job table a cycle ahead, to keep the table select out of
  // the adds. The cross terms and the low sum are added in 16-bit halves whose carries go in a
  // stage later, because a 32-bit add after a register missed the clock there.
  logic   [      31:0]                 stride_q;
  logic   [Stages-1:0]                 pipe_valid_q;
  logic   [Stages-1:0][HazW-1:0]       pipe_entry_q;
  claim_t [Stages-1:0]                 pipe_claim_q;
  logic   [       1:0][     3:0][23:0] part_q;
  logic   [       1:0][     1:0][31:0] prod_q;
  logic   [ AddrW-1:0]                 base_q;
  logic   [ AddrW-1:0]                 state_base_q;
  logic   [      16:0]                 mid_low_q;
  logic   [      16:0]                 mid_high_q;
  logic   [      16:0]                 low_low_q;
  logic   [      16:0]                 low_high_q;
  logic   [      31:0]                 high_q;
  logic   [      33:0]                 low_sum_q;
  logic   [      31:0]                 high_sum_q;
  logic   [ AddrW-1:0]                 row_addr_q;
  logic   [ AddrW-1:0]                 state_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[Stages-2:0], claim_take};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_entry_q[0] <= claim_entry_i;
    pipe_claim_q[0] <= claim_i;
    stride_q        <= desc.row_stride;
    for (int s = 1; s < Stages; s++) begin
      pipe_entry_q[s] <= pipe_entry_q[s-1];
      pipe_claim_q[s] <= pipe_claim_q[s-1];
    end
    for (int h = 0; h < 2; h++) begin
      for (int q = 0; q < 4; q++) begin
        part_q[h][q] <= 24'(pipe_claim_q[0].index[16*h+:16]) * 24'(stride_q[8*q+:8]);
      end
    end
    for (int h = 0; h < 2; h++) begin
      for (int k = 0; k < 2; k++) begin
        prod_q[h][k] <= 32'(part_q[h][2*k]) + {part_q[h][2*k+1], 8'd0};
      end
    end
    base_q       <= desc.table_base;
    state_base_q <= desc.state_base;

    // Add the cross terms and the low base in halves
    mid_low_q    <= 17'(prod_q[0][1][15:0]) + 17'(prod_q[1][0][15:0]);
    mid_high_q   <= 17'(prod_q[0][1][31:16]) + 17'(prod_q[1][0][31:16]);
    low_low_q    <= 17'(prod_q[0][0][15:0]) + 17'(base_q[15:0]);
    low_high_q   <= 17'(prod_q[0][0][31:16]) + 17'(base_q[31:16]);
    high_q       <= prod_q[1][1] + base_q[63:32];

    // Take in the carries of the halves
    low_sum_q    <= {18'(low_high_q) + 18'(mid_low_q[15:0]) + 18'(low_low_q[16]), low_low_q[15:0]};
    high_sum_q   <= high_q + 32'(mid_high_q) + 32'(mid_low_q[16]);
    row_addr_q   <= {high_sum_q + 32'(low_sum_q[33:32]), low_sum_q[31:0]};
    state_addr_q <= state_base_q + {30'd0, pipe_claim_q[4].index, 2'b00};
  end

  // Issue a claimed update
  logic              issue_valid;
  logic   [HazW-1:0] issue_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  claim_t            issue_claim;
  /* verilator lint_on UNUSEDSIGNAL */

  assign issue_valid    = pipe_valid_q[Stages-1];
  assign issue_entry    = pipe_entry_q[Stages-1];
  assign issue_claim    = pipe_claim_q[Stages-1];

  assign issue_valid_o  = issue_valid && adagrad;
  assign issue_entry_o  = issue_entry;
  assign issue_handle_o = issue_claim.handle;
  assign issue_slot_o   = issue_claim.slot;
  assign issue_scale_o  = issue_claim.scale;
  assign row_addr_o     = row_addr_q;
  assign state_addr_o   = state_addr_q;

  // Queue row reads. SGD rows come from the issue pipeline and Adagrad rows from the rate chain.
  always_comb begin
    if (adagrad) begin
      row_push_o  = rate_valid_i;
      row_o.entry = rate_entry_i;
      row_o.addr  = rate_row_addr_i;
      row_o.slot  = rate_slot_i;
      row_o.scale = rate_scale_i;
      row_o.rate  = rate_i;
    end else begin
      row_push_o  = issue_valid;
      row_o.entry = issue_entry;
      row_o.addr  = row_addr_q;
      row_o.slot  = issue_claim.slot;
      row_o.scale = issue_claim.scale;
      row_o.rate  = desc.lr;
    end
  end

  assign rate_pop_o = adagrad && row_pop_i;
  assign issue_pop  = adagrad ? pend_pop_i : row_pop_i;

  // Pick the state word, four-byte aligned, by offset / 4
  assign state_beat_value_o = beat_data_i[{beat_i.offset[5:2], 5'b00000}+:FpW];
  assign state_beat_err_o   = beat_i.status == StatusReadError;
  assign sum_req_valid_o    = sum_req_valid_i && !halt_q;

  // Return the bag handle of each finished row
  assign used_valid_o  = rdone_valid_i;
  assign used_handle_o = owner_handle_q[rdone_i.entry];

  // Count rows read and not yet finished by the row path
  logic [RowsW-1:0] rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q <= '0;
    end else begin
      rows_q <= rows_q + RowsW'(ctx_valid_i) - RowsW'(rdone_valid_i);
    end
  end

  // Send each beat to its reader
  assign grad_beat_valid_o = beat_valid_i && (beat_i.slot == UpdRdGrad);
  assign row_beat_valid_o = beat_valid_i && (beat_i.slot == UpdRdRow);
  assign state_beat_o = beat_valid_i && (beat_i.slot == UpdRdState);
  assign beat_ready_o      = (beat_i.slot == UpdRdGrad) ? grad_beat_ready_i :
      ((beat_i.slot == UpdRdRow) ? row_beat_ready_i : 1'b1);

  // Wait for the row and state write responses of every issued update
  logic [Entries-1:0] wait_row_q;
  logic [Entries-1:0] wait_state_q;
  logic [   HazW-1:0] resp_entry;
  logic               resp_state;
  logic               resp_release;
  logic               drain_any;
  logic               drain_release;
  logic [   HazW-1:0] drain_entry;
  logic               drain_clear_row;
  logic               drain_clear_state;
  logic               drain_swallow;
  logic               drain_wstate;
  logic               drain_row;
  logic               drain_pend;
  logic               freed;
  logic [   HazW-1:0] freed_entry;

  assign resp_entry = wresp_i.tag[HazW-1:0];
  assign resp_state = (wresp_i.tag[WrTagW-1:HazW] == WrTagState);
  assign resp_release = wresp_valid_i &&
      (resp_state ? !wait_row_q[resp_entry] : !wait_state_q[resp_entry]);

  // After a halt, retire one waiting item a cycle in a cycle without a write response, so that
  // at most one entry is released a cycle
  always_comb begin
    drain_swallow = 1'b0;
    drain_wstate  = 1'b0;
    drain_row     = 1'b0;
    drain_pend    = 1'b0;
    drain_claim   = 1'b0;
    drain_any     = halt_q && !wresp_valid_i;
    if (drain_any) begin
      if (swallow_ready_i) drain_swallow = 1'b1;
      else if (drop_ready_i) drain_wstate = 1'b1;
      else if (row_valid_i && !piece_i) drain_row = 1'b1;
      else if (flush_ready_i) drain_pend = 1'b1;
      else drain_claim = 1'b1;
    end
  end

  assign swallow_o  = drain_swallow;
  assign drop_o     = drain_wstate;
  assign row_drop_o = drain_row;
  assign flush_o    = drain_pend;

  always_comb begin
    drain_entry       = claim_entry_i;
    drain_clear_row   = 1'b0;
    drain_clear_state = 1'b0;
    if (drain_swallow) begin
      drain_entry     = swallow_entry_i;
      drain_clear_row = 1'b1;
    end else if (drain_wstate) begin
      drain_entry       = wstate_entry_i;
      drain_clear_state = 1'b1;
    end else if (drain_row) begin
      drain_entry     = row_entry_i;
      drain_clear_row = 1'b1;
    end else if (drain_pend) begin
      drain_entry       = flush_entry_i;
      drain_clear_row   = 1'b1;
      drain_clear_state = 1'b1;
    end
  end

  assign drain_release = claim_drop ||
      ((drain_clear_row || drain_clear_state) &&
       (drain_clear_row || !wait_row_q[drain_entry]) &&
       (drain_clear_state || !wait_state_q[drain_entry]));

  assign freed = resp_release || drain_release;
  assign freed_entry = resp_release ? resp_entry : drain_entry;

  // Register the release to keep the response lookup out of the table's own critical path. The
  // entry stays busy for one more cycle, which only delays its next update.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_o <= 1'b0;
      release_entry_o <= '0;
    end else begin
      release_valid_o <= freed;
      release_entry_o <= freed_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_row_q   <= '0;
      wait_state_q <= '0;
    end else begin
      if (issue_valid) begin
        wait_row_q[issue_entry]   <= 1'b1;
        wait_state_q[issue_entry] <= adagrad;
      end
      if (wresp_valid_i && !resp_state) begin
        wait_row_q[resp_entry] <= 1'b0;
      end
      if (wresp_valid_i && resp_state) begin
        wait_state_q[resp_entry] <= 1'b0;
      end
      if (drain_clear_row) begin
        wait_row_q[drain_entry] <= 1'b0;
      end
      if (drain_clear_state) begin
        wait_state_q[drain_entry] <= 1'b0;
      end
    end
  end

  // Halt on a failing row, state or gradient beat as it arrives. The row path raises no write
  // command earlier than two cycles after the beat, so the write merge drops the failed row.
  logic beat_failed;

  assign beat_failed = beat_valid_i && (beat_i.status == StatusReadError);

  // Halt on a read error at row port 0 while the job has reads out. The port carries only this
  // job's reads then, and the flag arrives long before the reorder buffer delivers the beat.
  logic running_q;
  logic port_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q  <= 1'b0;
      port_err_q <= 1'b0;
    end else begin
      running_q  <= rd_valid_i || (running_q && !complete);
      port_err_q <= port_r_valid_i && port_r_ready_i && port_r_error_i && running_q;
    end
  end

  // Register errors found after the front
  logic event_state_q;
  logic event_row_q;
  logic event_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_state_q <= 1'b0;
      event_row_q   <= 1'b0;
      event_write_q <= 1'b0;
    end else begin
      event_state_q <= state_beat_o && (beat_i.status == StatusReadError);
      event_row_q   <= rdone_valid_i && rdone_i.err;
      event_write_q <= wresp_valid_i && wresp_i.err;
    end
  end

  // Keep the batch position of each entry in one RAM per error source, since all three can fail
  // in one cycle. Each is read in the cycle that the event is registered, so the position is
  // out with the event.
  localparam int unsigned Sources = 3;

  typedef struct packed {
    logic [BagW-1:0] bag;
    logic [31:0]     pos;
  } owner_t;

  owner_t                         owner_in;
  logic   [Sources-1:0]           owner_read;
  logic   [Sources-1:0][HazW-1:0] owner_read_entry;
  owner_t [Sources-1:0]           owner;

  assign owner_in.bag        = claim_i.bag;
  assign owner_in.pos        = claim_i.pos;
  assign owner_read[0]       = state_beat_o && (beat_i.status == StatusReadError);
  assign owner_read[1]       = rdone_valid_i && rdone_i.err;
  assign owner_read[2]       = wresp_valid_i && wresp_i.err;
  assign owner_read_entry[0] = beat_i.win[HazW-1:0];
  assign owner_read_entry[1] = rdone_i.entry;
  assign owner_read_entry[2] = resp_entry;

  for (genvar k = 0; k < Sources; k++) begin : g_owner
    cur_ram_1r1w #(
        .Words(Entries),
        .Width($bits(owner_t))
    ) u_owner_ram (
        .clk_i       (clk_i),
        .write_i     (claim_take),
        .write_addr_i(claim_entry_i),
        .wdata_i     (owner_in),
        .read_i      (owner_read[k]),
        .read_addr_i (owner_read_entry[k]),
        .rdata_o     (owner[k])
    );
  end

  // Keep the earliest failing position in batch order. The owner lookup, the choice among errors
  // and the merge with the kept stop take a cycle each to meet the clock. The halt still follows
  // an error at once, and the job completes only after these stages have emptied.
  localparam int unsigned Events = 4;

  typedef struct packed {
    logic            valid;
    status_e         status;
    logic [BagW-1:0] bag;
    logic [31:0]     pos;
  } failure_t;

  failure_t [Events-1:0] event_failure;
  logic     [Events-1:0] event_valid;
  logic     [Events-1:0] event_halt;
  failure_t [Events-1:0] found_q;
  failure_t [       1:0] pair;
  failure_t              earliest;
  failure_t              earliest_q;
  logic                  stop_take;

  assign event_valid = {event_write_q, event_row_q, event_state_q, front_stop_valid_i};
  assign event_halt  = {3'b111, front_stop_halt_i};

  // Look up the owners of the failing entries
  always_comb begin
    event_failure[0] = '{
        front_stop_valid_i,
        front_stop_status_i,
        front_stop_bag_i,
        front_stop_pos_i
    };
    event_failure[1] = '{event_state_q, StatusReadError, owner[0].bag, owner[0].pos};
    event_failure[2] = '{event_row_q, StatusReadError, owner[1].bag, owner[1].pos};
    event_failure[3] = '{event_write_q, StatusWriteError, owner[2].bag, owner[2].pos};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q <= '0;
    end else begin
      found_q <= event_failure;
    end
  end

  // Pick the earliest of each pair, then of both pairs, with the lower event winning a tie
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      pair[p] = found_q[2*p];
      if (found_q[2*p+1].valid && (!found_q[2*p].valid ||
          ({found_q[2*p+1].bag, found_q[2*p+1].pos} < {found_q[2*p].bag, found_q[2*p].pos}))) begin
        pair[p] = found_q[2*p+1];
      end
    end
    earliest = pair[0];
    if (pair[1].valid && (!pair[0].valid ||
        ({pair[1].bag, pair[1].pos} < {pair[0].bag, pair[0].pos}))) begin
      earliest = pair[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      earliest_q <= '0;
    end else begin
      earliest_q <= earliest;
    end
  end

  // Merge with the kept stop, which wins a tie
  assign stop_take = earliest_q.valid &&
      (!stop_q || ({earliest_q.bag, earliest_q.pos} < {stop_bag_q, stop_pos_q}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q        <= 1'b0;
      stop_status_q <= StatusOk;
      stop_bag_q    <= '0;
      stop_pos_q    <= '0;
      halt_q        <= 1'b0;
    end else if (complete) begin
      stop_q <= 1'b0;
      halt_q <= 1'b0;
    end else begin
      if (stop_take) begin
        stop_q        <= 1'b1;
        stop_status_q <= earliest_q.status;
        stop_bag_q    <= earliest_q.bag;
        stop_pos_q    <= earliest_q.pos;
      end
      halt_q <= halt_q || beat_failed || port_err_q || ((event_valid & event_halt) != '0);
    end
  end

  // Complete the job once every read and write has come back
  logic done_valid_q;
  logic use_end;
  logic drained;
  logic finish;

  assign drained = end_i && table_idle_i && !claim_valid_i && (pipe_valid_q == '0) &&
      !row_valid_i && !adagrad_busy_i && !writes_busy_i && (rows_q == '0) && !rd_valid_i &&
      (wait_row_q == '0) && (wait_state_q == '0) && !event_state_q && !event_row_q &&
      !event_write_q && !front_stop_valid_i && !found_q[0].valid && !found_q[1].valid &&
      !found_q[2].valid && !found_q[3].valid && !earliest_q.valid;
  assign finish = drained && !done_valid_q;
  assign finish_o = finish;
  assign complete = finish && quiet_i;
  assign use_end = !stop_q ||
      ((end_status_i != StatusOk) && ({end_bag_i, 32'd0} < {stop_bag_q, stop_pos_q}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_o       <= '0;
    end else begin
      if (done_valid_q && done_ready_i) begin
        done_valid_q <= 1'b0;
      end
      if (complete) begin
        done_valid_q     <= 1'b1;
        done_o.job       <= job_i;
        done_o.zeroed    <= zeroed_i;
        done_o.status    <= use_end ? end_status_i : stop_status_q;
        done_o.bags      <= use_end ? end_bag_i : stop_bag_q;
        done_o.error_bag <= use_end ? ((end_status_i == StatusOk) ? '0 : end_bag_i) : stop_bag_q;
        done_o.error_pos <= use_end ? '0 : stop_pos_q;
      end
    end
  end

  assign done_valid_o = done_valid_q;

`ifndef SYNTHESIS
  // Handshakes hold while stalled
  a_done_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ));

  // At most one read-modify-write per entry
  a_one_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid |-> !wait_row_q[issue_entry] && !wait_state_q[issue_entry]);

  a_resp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wresp_valid_i |-> (resp_state ? wait_state_q[resp_entry] : wait_row_q[resp_entry]));

  // Claims of one entry follow batch order, and an entry is released once per claim
  logic [Entries-1:0]            owned_q;
  logic [Entries-1:0]            seen_q;
  logic [Entries-1:0][BagW+31:0] last_key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      seen_q  <= '0;
    end else begin
      if (freed) begin
        owned_q[freed_entry] <= 1'b0;
      end
      if (claim_take) begin
        owned_q[claim_entry_i]    <= 1'b1;
        seen_q[claim_entry_i]     <= !complete;
        last_key_q[claim_entry_i] <= {claim_i.bag, claim_i.pos};
      end
      if (complete) begin
        seen_q <= '0;
      end
    end
  end

  a_claim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      claim_valid_i && claim_ready_o |-> !owned_q[claim_entry_i]);

  a_claim_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      claim_valid_i && claim_ready_o && seen_q[claim_entry_i]
      |-> ({claim_i.bag, claim_i.pos} > last_key_q[claim_entry_i]));

  a_release_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      freed && !claim_drop |-> owned_q[freed_entry]);

  a_release_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(resp_release && drain_release));

  // Nothing new issues after a read or write error
  a_halt_claims :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_q |-> !claim_take);

  a_halt_after_failed_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_failed |=> halt_q);

  a_halt_after_port_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_r_valid_i && port_r_ready_i && port_r_error_i && running_q |=> port_err_q ##1 halt_q);

  a_running_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |=> running_q);

  a_halt_loads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_q |-> !new_valid_i);

  // The row queue never overflows, because the credits cover it
  a_rows_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_push_o |-> row_room_i);

  // An entry that reports an error is owned, so it is never claimed in the same cycle
  for (genvar k = 0; k < Sources; k++) begin : g_owner_check
    a_owner_not_claimed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        owner_read[k] |-> !(claim_take && (claim_entry_i == owner_read_entry[k])));
  end

  a_adagrad_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_o |-> issue_room_i);
`endif

endmodule
