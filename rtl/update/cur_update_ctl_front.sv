// Update index checks and gradient loads

module cur_update_ctl_front #(
    parameter cur_pkg::cfg_t Cfg   = cur_pkg::CfgTraining,
    parameter int unsigned   Ahead = 512
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  cur_pkg::job_t           [                 Cfg.jobs-1:0] job_table_i,
    input  logic                    [                 Cfg.jobs-1:0] abort_i,
    input  logic                                                    bwd_valid_i,
    output logic                                                    bwd_ready_o,
    input  cur_pkg::bwd_t                                           bwd_i,
    output logic                                                    load_valid_o,
    input  logic                                                    load_ready_i,
    output cur_update_pkg::gload_t                                  load_o,
    input  logic                                                    ready_valid_i,
    output logic                                                    ready_ready_o,
    input  cur_update_pkg::gready_t                                 ready_i,
    output logic                                                    free_valid_o,
    output logic                    [cur_update_pkg::GradSlotW-1:0] free_slot_o,
    output logic                                                    upd_valid_o,
    input  logic                                                    upd_ready_i,
    output logic                    [          cur_pkg::IndexW-1:0] upd_index_o,
    output logic                    [cur_update_pkg::GradSlotW-1:0] upd_handle_o,
    output logic                    [cur_update_pkg::GradSlotW-1:0] upd_slot_o,
    output logic                    [             cur_pkg::FpW-1:0] upd_scale_o,
    output logic                    [            cur_pkg::BagW-1:0] upd_bag_o,
    output logic                    [                         31:0] upd_pos_o,
    input  logic                                                    used_valid_i,
    input  logic                    [cur_update_pkg::GradSlotW-1:0] used_handle_i,
    output logic                                                    new_valid_o,
    output logic                    [cur_update_pkg::GradSlotW-1:0] new_handle_o,
    input  logic                                                    halt_i,
    input  logic                                                    finish_i,
    output logic                                                    stop_valid_o,
    output cur_pkg::status_e                                        stop_status_o,
    output logic                    [            cur_pkg::BagW-1:0] stop_bag_o,
    output logic                    [                         31:0] stop_pos_o,
    output logic                                                    stop_halt_o,
    output logic                                                    end_o,
    output cur_pkg::status_e                                        end_status_o,
    output logic                    [            cur_pkg::BagW-1:0] end_bag_o,
    output logic                                                    zeroed_o,
    output logic                    [            cur_pkg::JobW-1:0] job_o,
    output logic                                                    quiet_o
);

  import cur_pkg::*;
  import cur_update_pkg::*;

  localparam int unsigned JobIdxW = $clog2(Cfg.jobs);
  localparam int unsigned Handles = GradSlots;
  localparam int unsigned HandleW = GradSlotW;
  localparam int unsigned CountW = LenW + 1;
  localparam int unsigned LoadsW = HandleW + 1;
  localparam logic [FpW-1:0] FpOne = 32'h3F80_0000;

  // One update waiting for its bag's gradient
  typedef struct packed {
    logic [IndexW-1:0]  index;
    logic [HandleW-1:0] handle;
    logic [FpW-1:0]     weight;
    logic [BagW-1:0]    bag;
    logic [31:0]        pos;
  } ahead_t;

  // Job of the stream; the descriptor is read in part
  logic  [JobW-1:0] job_q;
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t            desc;
  /* verilator lint_on UNUSEDSIGNAL */

  assign desc  = job_table_i[JobIdxW'(job_q)].desc;
  assign job_o = job_q;

  // Register the stream
  logic bwd_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  bwd_t bwd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic front_go;
  logic front_busy;

  assign bwd_ready_o = !bwd_valid_q || front_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bwd_valid_q <= 1'b0;
      job_q       <= '0;
    end else if (bwd_ready_o) begin
      bwd_valid_q <= bwd_valid_i;
      if (bwd_valid_i) begin
        job_q <= bwd_i.job;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (bwd_valid_i && bwd_ready_o) begin
      bwd_q <= bwd_i;
    end
  end

  // Classify the position
  logic is_index;
  logic is_empty;
  logic is_end;
  logic pad;
  logic in_range;
  logic updating;

  assign is_index = bwd_valid_q && (bwd_q.kind == BwdIndex);
  assign is_empty = bwd_valid_q && (bwd_q.kind == BwdEmpty);
  assign is_end = bwd_valid_q && (bwd_q.kind == BwdEnd);
  assign pad = desc.pad_en && (bwd_q.index[31:0] == desc.pad_index[31:0]) &&
      (!desc.index64 || (bwd_q.index[63:32] == desc.pad_index[63:32]));
  assign in_range = (bwd_q.index[63:32] == '0) && (bwd_q.index[31:0] < desc.row_count);
  assign updating = is_index && !bwd_q.err && !pad && in_range;

  // Job state
  logic                  open_q;
  logic                  front_stop_q;
  logic                  abort_q;
  logic                  end_q;
  status_e               end_status_q;
  logic    [   BagW-1:0] end_bag_q;
  logic                  zeroed_q;
  logic    [  AddrW-1:0] bag_addr_q;
  logic                  bag_loaded_q;
  logic    [HandleW-1:0] bag_handle_q;
  logic    [  AddrW-1:0] bag_addr;

  assign bag_addr = open_q ? bag_addr_q : desc.grad_base;

  // Handles of loaded bags
  logic [Handles-1:0]              alloc_q;
  logic [Handles-1:0]              loaded_q;
  logic [Handles-1:0]              ready_q;
  logic [Handles-1:0]              closed_q;
  logic [Handles-1:0][HandleW-1:0] slot_q;
  logic [Handles-1:0][    FpW-1:0] scale_q;
  logic [Handles-1:0][   BagW-1:0] first_bag_q;
  logic [Handles-1:0][       31:0] first_pos_q;
  logic [Handles-1:0][ CountW-1:0] total_q;
  logic [Handles-1:0][ CountW-1:0] used_q;
  logic [HandleW-1:0]              free_handle;
  logic                            handle_free;

  always_comb begin
    free_handle = '0;
    for (int h = Handles - 1; h >= 0; h--) begin
      if (!alloc_q[h]) free_handle = HandleW'(h);
    end
  end

  assign handle_free = !(&alloc_q);

  // Load register towards the gradient unit
  logic                 load_valid_q;
  gload_t               load_q;
  logic   [HandleW-1:0] load_handle_q;
  logic                 load_fire;

  assign load_fire    = load_valid_q && load_ready_i;
  assign load_valid_o = load_valid_q;
  assign load_o       = load_q;

  // Decide the front
  logic   ahead_valid;
  ahead_t ahead_in;
  ahead_t ahead_head;
  logic   ahead_pop;
  logic   ahead_drop;
  logic   ahead_wait;
  logic   need_load;
  logic   ahead_room;
  logic   ahead_push;
  logic   abort_take;
  logic   abort_here;
  logic   bag_ends;
  logic   abort_stop_q;

  assign need_load = updating && !bag_loaded_q;
  assign abort_take = abort_q && !abort_stop_q && !halt_i;
  assign abort_here = abort_take && !ahead_valid && (is_index || is_empty) && !front_stop_q;
  assign front_busy = !front_stop_q && !abort_here && ((need_load && (!handle_free || load_valid_q))
      || (updating && !ahead_room));
  assign front_go = bwd_valid_q && !front_busy;
  assign ahead_push = front_go && updating && !front_stop_q && !abort_here && !halt_i;
  assign bag_ends   = front_go && !front_stop_q && !abort_here && !halt_i &&
      ((is_index && bwd_q.bag_last) || is_empty);

  // Lookahead of updates, so that gradient loads run ahead of the table

  assign ahead_in.index = bwd_q.index;
  assign ahead_in.handle = need_load ? free_handle : bag_handle_q;
  assign ahead_in.weight = bwd_q.weight;
  assign ahead_in.bag = bwd_q.bag;
  assign ahead_in.pos = bwd_q.pos;

  cur_update_queue #(
      .data_t(ahead_t),
      .Depth (Ahead)
  ) u_ahead (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ahead_push),
      .in_ready_o (ahead_room),
      .in_data_i  (ahead_in),
      .out_valid_o(ahead_valid),
      .out_ready_i(ahead_pop),
      .out_data_o (ahead_head)
  );

  // An update enters the table once its bag's gradient is in the buffer. After a software abort
  // the waiting updates have not entered the table and are dropped.
  assign ahead_drop = ahead_valid && (halt_i || abort_stop_q);
  assign ahead_wait = !ready_q[ahead_head.handle];
  assign upd_valid_o = ahead_valid && !ahead_drop && !ahead_wait && !abort_q;
  assign ahead_pop = ahead_drop || (upd_valid_o && upd_ready_i);

  assign upd_index_o = ahead_head.index;
  assign upd_handle_o = ahead_head.handle;
  assign upd_slot_o = slot_q[ahead_head.handle];
  assign upd_scale_o = (desc.pool == PoolWeighted) ? ahead_head.weight : scale_q[ahead_head.handle];
  assign upd_bag_o = ahead_head.bag;
  assign upd_pos_o = ahead_head.pos;

  // Take loaded gradients in load order
  logic               order_valid;
  logic [HandleW-1:0] order_head;
  logic               ready_fire;

  assign ready_ready_o = 1'b1;
  assign ready_fire    = ready_valid_i && order_valid;

  cur_fifo #(
      .data_t(logic [HandleW-1:0]),
      .Depth (Handles)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (load_fire),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data_i  (load_handle_q),
      .out_valid_o(order_valid),
      .out_ready_i(ready_fire),
      .out_data_o (order_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Free one finished handle a cycle, visiting the handles in turn. At the end of a stopped
  // job every handle left is freed, because bags after the stop never finish their updates.
  logic [HandleW-1:0] sweep_q;
  logic               sweep_free;
  logic               sweep_done;

  assign sweep_done = closed_q[sweep_q] && (used_q[sweep_q] == total_q[sweep_q]);
  assign sweep_free = alloc_q[sweep_q] && (!loaded_q[sweep_q] || ready_q[sweep_q]) &&
      (sweep_done || (finish_i && !load_valid_q && !ahead_valid));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q      <= '0;
      free_valid_o <= 1'b0;
      free_slot_o  <= '0;
    end else begin
      sweep_q      <= sweep_q + 1'b1;
      free_valid_o <= sweep_free && loaded_q[sweep_q];
      free_slot_o  <= slot_q[sweep_q];
    end
  end

  // Track handles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q  <= '0;
      loaded_q <= '0;
      ready_q  <= '0;
      closed_q <= '0;
      total_q  <= '0;
      used_q   <= '0;
    end else begin
      if (sweep_free) begin
        alloc_q[sweep_q]  <= 1'b0;
        loaded_q[sweep_q] <= 1'b0;
        ready_q[sweep_q]  <= 1'b0;
      end
      if (ahead_push && need_load) begin
        alloc_q[free_handle]  <= 1'b1;
        closed_q[free_handle] <= 1'b0;
        total_q[free_handle]  <= CountW'(1);
        used_q[free_handle]   <= '0;
      end else if (ahead_push) begin
        total_q[bag_handle_q] <= total_q[bag_handle_q] + 1'b1;
      end
      if (bag_ends && (bag_loaded_q || need_load)) begin
        closed_q[need_load?free_handle : bag_handle_q] <= 1'b1;
      end
      if (load_fire) begin
        loaded_q[load_handle_q] <= 1'b1;
      end
      if (ready_fire) begin
        ready_q[order_head] <= 1'b1;
      end
      if (used_valid_i) begin
        used_q[used_handle_i] <= used_q[used_handle_i] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ahead_push && need_load) begin
      first_bag_q[free_handle] <= bwd_q.bag;
      first_pos_q[free_handle] <= bwd_q.pos;
    end
    if (ready_fire) begin
      slot_q[order_head]  <= ready_i.slot;
      scale_q[order_head] <= (desc.pool == PoolMean) ? ready_i.scale : FpOne;
    end
  end

  // Issue the bag's gradient load with its first update. A halt cancels a load not yet taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q  <= 1'b0;
      load_handle_q <= '0;
    end else begin
      if (ahead_push && need_load) begin
        load_valid_q  <= 1'b1;
        load_handle_q <= free_handle;
      end else if (load_fire || halt_i) begin
        load_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ahead_push && need_load) begin
      load_q.job   <= job_q;
      load_q.bag   <= bwd_q.bag;
      load_q.addr  <= bag_addr;
      load_q.count <= bwd_q.count;
    end
  end

  // Follow the bags and the end of the job

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      front_stop_q <= 1'b0;
      abort_q      <= 1'b0;
      abort_stop_q <= 1'b0;
      end_q        <= 1'b0;
      end_status_q <= StatusOk;
      end_bag_q    <= '0;
      zeroed_q     <= 1'b0;
      bag_addr_q   <= '0;
      bag_loaded_q <= 1'b0;
      bag_handle_q <= '0;
    end else if (finish_i && quiet_o) begin
      open_q       <= 1'b0;
      front_stop_q <= 1'b0;
      abort_q      <= 1'b0;
      abort_stop_q <= 1'b0;
      end_q        <= 1'b0;
      zeroed_q     <= 1'b0;
      bag_loaded_q <= 1'b0;
    end else begin
      if (front_go) begin
        open_q <= !is_end;
      end
      if (front_go && is_end) begin
        end_q        <= 1'b1;
        end_status_q <= bwd_q.status;
        end_bag_q    <= bwd_q.bag;
      end
      if (abort_i[JobIdxW'(job_q)] && (open_q || bwd_valid_q || end_q) && !(end_q && !ahead_valid)) begin
        abort_q <= 1'b1;
      end
      if (abort_take && ahead_valid) begin
        abort_stop_q <= 1'b1;
      end
      if (front_go && !front_stop_q && (abort_here || (is_index && (bwd_q.err ||
                                                                      (!pad && !in_range && desc.bounds_abort))))) begin
        front_stop_q <= 1'b1;
      end
      if ((abort_take && ahead_valid) || halt_i) begin
        front_stop_q <= 1'b1;
      end
      if (front_go && !front_stop_q && !abort_here && is_index && !bwd_q.err && !pad && !in_range) begin
        zeroed_q <= zeroed_q || !desc.bounds_abort;
      end
      if (bag_ends) begin
        bag_addr_q   <= bag_addr + AddrW'(desc.grad_stride);
        bag_loaded_q <= 1'b0;
      end else begin
        if (front_go) begin
          bag_addr_q <= bag_addr;
        end
        if (ahead_push && need_load) begin
          bag_loaded_q <= 1'b1;
          bag_handle_q <= free_handle;
        end
      end
    end
  end

  // Report the position where the front or a gradient read stops the job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_valid_o  <= 1'b0;
      stop_status_o <= StatusOk;
      stop_bag_o    <= '0;
      stop_pos_o    <= '0;
      stop_halt_o   <= 1'b0;
    end else begin
      stop_valid_o <= 1'b0;
      stop_halt_o  <= 1'b0;
      if (ready_fire && ready_i.err) begin
        stop_valid_o  <= 1'b1;
        stop_status_o <= StatusReadError;
        stop_bag_o    <= first_bag_q[order_head];
        stop_pos_o    <= first_pos_q[order_head];
        stop_halt_o   <= 1'b1;
      end else if (abort_take && ahead_valid) begin
        stop_valid_o  <= 1'b1;
        stop_status_o <= StatusAborted;
        stop_bag_o    <= ahead_head.bag;
        stop_pos_o    <= ahead_head.pos;
      end else if (front_go && !front_stop_q && (is_index || is_empty)) begin
        stop_bag_o <= bwd_q.bag;
        stop_pos_o <= is_empty ? '0 : bwd_q.pos;
        if (abort_here) begin
          stop_valid_o  <= 1'b1;
          stop_status_o <= StatusAborted;
        end else if (is_index && bwd_q.err) begin
          stop_valid_o  <= 1'b1;
          stop_status_o <= StatusReadError;
        end else if (is_index && !pad && !in_range && desc.bounds_abort) begin
          stop_valid_o  <= 1'b1;
          stop_status_o <= StatusOutOfRange;
        end
      end
    end
  end

  logic [LoadsW-1:0] loads_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loads_q <= '0;
    end else begin
      loads_q <= loads_q + LoadsW'(load_fire) - LoadsW'(ready_fire);
    end
  end

  assign new_valid_o = ahead_push && need_load;
  assign new_handle_o = free_handle;
  assign end_o = end_q;
  assign end_status_o = end_status_q;
  assign end_bag_o = end_bag_q;
  assign zeroed_o = zeroed_q;
  assign quiet_o = end_q && !ahead_valid && !load_valid_q && (loads_q == '0) && (alloc_q == '0);

`ifndef SYNTHESIS
  a_bwd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bwd_valid_i && !bwd_ready_o |=> bwd_valid_i && $stable(
      bwd_i
  ));

  a_load_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_valid_o && !load_ready_i && !halt_i |=> load_valid_o && $stable(
      load_o
  ));

  // A halt or an abort may withdraw an update that the table has not taken
  a_upd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      upd_valid_o && !upd_ready_i && !halt_i && !abort_q |=> upd_valid_o && $stable(
      upd_index_o
  ) && $stable(
      upd_pos_o
  ) || halt_i || abort_q);

  a_ready_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_valid_i |-> order_valid);

  a_used_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      used_valid_i |-> alloc_q[used_handle_i] && (used_q[used_handle_i] < total_q[used_handle_i]));

  a_one_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bwd_valid_i && (open_q || bwd_valid_q) |-> bwd_i.job == job_q);

  a_no_load_after_halt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_i |-> !(ahead_push && need_load));
`endif

endmodule
