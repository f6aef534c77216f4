// Curassow-SLS APB register file

module cur_regs_file #(
    parameter cur_pkg::cfg_t Cfg       = cur_pkg::CfgDefault,
    parameter type           apb_req_t = cur_pkg::apb_req_t,
    parameter type           apb_rsp_t = cur_pkg::apb_rsp_t
) (
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Protection and the byte offset within a word do not change the access
    input  apb_req_t                                                            apb_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output apb_rsp_t                                                            apb_rsp_o,
    output logic                 [   cur_pkg::Rings-1:0]                        ring_ready_o,
    output logic                 [   cur_pkg::Rings-1:0][   cur_pkg::AddrW-1:0] desc_base_o,
    output logic                 [   cur_pkg::Rings-1:0][cur_pkg::DescIdxW-1:0] desc_head_o,
    output logic                 [   cur_pkg::Rings-1:0][   cur_pkg::AddrW-1:0] cpl_base_o,
    output logic                 [   cur_pkg::Rings-1:0][cur_pkg::DescIdxW-1:0] cpl_tail_o,
    output logic                 [   cur_pkg::Rings-1:0]                        abort_o,
    input  logic                 [   cur_pkg::Rings-1:0]                        ring_busy_i,
    input  logic                                                                fetch_valid_i,
    input  logic                 [   cur_pkg::RingW-1:0]                        fetch_ring_i,
    input  logic                                                                desc_err_valid_i,
    input  logic                 [   cur_pkg::RingW-1:0]                        desc_err_ring_i,
    input  logic                 [cur_pkg::DescIdxW-1:0]                        desc_err_index_i,
    input  logic                                                                record_valid_i,
    input  logic                 [   cur_pkg::RingW-1:0]                        record_ring_i,
    input  logic                                                                record_err_i,
    input  logic                                                                record_irq_i,
    // verilator lint_off UNUSEDSIGNAL
    // The error record keeps the status, index, bag and position only
    input  cur_pkg::cpl_rec_t                                                   record_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                 [   cur_pkg::Rings-1:0]                        irq_o,
    output cur_pkg::cache_ctrl_t                                                cache_ctrl_o,
    output cur_pkg::cache_cmd_t                                                 cache_cmd_o,
    // verilator lint_off UNUSEDSIGNAL
    // A build without the cache reads no counter
    input  cur_pkg::cache_cnt_t  [        Cfg.ports-1:0]                        cache_cnt_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                                start_invalidate_i
);

  import cur_pkg::*;

  localparam int unsigned DescAlign = $clog2(DescBytes);
  localparam int unsigned CplAlign = $clog2(CplBytes);
  localparam int unsigned IrqBits = 3;
  localparam logic [3:0] PageGlobal = 4'h0;
  localparam logic [3:0] PageRings = 4'h1;

  // Decode the access
  logic             access;
  logic             write;
  logic [     31:0] strobe_mask;
  logic             global_page;
  logic             ring_page;
  logic [RingW-1:0] ring_sel;
  logic [      5:0] ring_offset;
  logic             global_mapped;
  logic             mapped;

  assign access = apb_req_i.psel && apb_req_i.penable;
  assign write = access && apb_req_i.pwrite;
  assign global_page = (apb_req_i.paddr[11:8] == PageGlobal);
  assign ring_page = (apb_req_i.paddr[11:8] == PageRings);
  assign ring_sel = apb_req_i.paddr[7:6];
  assign ring_offset = {apb_req_i.paddr[5:2], 2'b00};
  assign mapped = ring_page || (global_page && global_mapped);

  for (genvar b = 0; b < 4; b++) begin : g_strobe
    assign strobe_mask[8*b+:8] = {8{apb_req_i.pstrb[b]}};
  end

  // Ring registers
  logic [Rings-1:0]                    enable_q;
  logic [Rings-1:0]                    irq_enable_q;
  logic [Rings-1:0]                    halted_q;
  logic [Rings-1:0][AddrW-1:DescAlign] desc_base_q;
  logic [Rings-1:0][     DescIdxW-1:0] desc_size_q;
  logic [Rings-1:0][     DescIdxW-1:0] desc_tail_q;
  logic [Rings-1:0][     DescIdxW-1:0] desc_head_q;
  logic [Rings-1:0][ AddrW-1:CplAlign] cpl_base_q;
  logic [Rings-1:0][     DescIdxW-1:0] cpl_size_q;
  logic [Rings-1:0][     DescIdxW-1:0] cpl_head_q;
  logic [Rings-1:0][     DescIdxW-1:0] cpl_tail_q;
  logic [Rings-1:0][     DescIdxW-1:0] cpl_reserve_q;
  logic [Rings-1:0]                    cpl_full_q;
  logic [Rings-1:0]                    pending_q;
  logic [Rings-1:0][      IrqBits-1:0] irq_status_q;
  logic [Rings-1:0][              7:0] err_status_q;
  logic [Rings-1:0][     DescIdxW-1:0] err_index_q;
  logic [Rings-1:0][         BagW-1:0] err_bag_q;
  logic [Rings-1:0][             31:0] err_pos_q;
  logic [Rings-1:0]                    abort_q;
  logic [Rings-1:0][             31:0] ring_rdata;

  for (genvar r = 0; r < Rings; r++) begin : g_ring
    logic                write_ring;
    logic [        31:0] old_value;
    logic [        31:0] new_value;
    logic                write_ctrl;
    logic                write_config;
    logic                abort_take;
    logic                fetch;
    logic                record;
    logic                record_ok;
    logic                record_bad;
    logic                record_lost;
    logic                desc_err;
    logic                error_halt;
    logic [DescIdxW-1:0] desc_head_next;
    logic [DescIdxW-1:0] cpl_tail_next;
    logic [DescIdxW-1:0] reserve_next;
    logic [DescIdxW-1:0] reserve_prev;
    logic [DescIdxW-1:0] reserve_prev2;
    logic [DescIdxW-1:0] reserve_step;
    logic [ IrqBits-1:0] irq_set;
    logic [ IrqBits-1:0] irq_clear;

    assign write_ring   = write && ring_page && (ring_sel == RingW'(r));
    assign write_ctrl   = write_ring && (ring_offset == RingCtrl);
    assign write_config = write_ring && !enable_q[r] && !ring_busy_i[r] && !pending_q[r];
    assign new_value    = (old_value & ~strobe_mask) | (apb_req_i.pwdata & strobe_mask);
    assign abort_take   = write_ctrl && new_value[CtrlAbort] && !halted_q[r];
    assign fetch        = fetch_valid_i && (fetch_ring_i == RingW'(r));
    assign record       = record_valid_i && (record_ring_i == RingW'(r));
    assign record_ok    = record && !record_err_i;
    assign record_bad   = record_ok && (record_i.status != StatusOk);
    assign record_lost  = record && record_err_i;
    assign desc_err     = desc_err_valid_i && (desc_err_ring_i == RingW'(r));
    assign error_halt   = desc_err || record_lost;

    // Merge byte strobes into the old value
    always_comb begin
      unique case (ring_offset)
        RingCtrl:       old_value = {29'b0, irq_enable_q[r], 1'b0, enable_q[r]};
        RingDescBaseLo: old_value = {desc_base_q[r][31:DescAlign], DescAlign'(0)};
        RingDescBaseHi: old_value = desc_base_q[r][63:32];
        RingDescSize:   old_value = 32'(desc_size_q[r]);
        RingDescTail:   old_value = 32'(desc_tail_q[r]);
        RingCplBaseLo:  old_value = {cpl_base_q[r][31:CplAlign], CplAlign'(0)};
        RingCplBaseHi:  old_value = cpl_base_q[r][63:32];
        RingCplSize:    old_value = 32'(cpl_size_q[r]);
        RingCplHead:    old_value = 32'(cpl_head_q[r]);
        default:        old_value = '0;
      endcase
    end

    // Step the hardware pointers
    assign desc_head_next = (desc_head_q[r] + 1'b1 == desc_size_q[r]) ? '0 : desc_head_q[r] + 1'b1;
    assign cpl_tail_next = (cpl_tail_q[r] + 1'b1 == cpl_size_q[r]) ? '0 : cpl_tail_q[r] + 1'b1;
    assign reserve_next = (cpl_reserve_q[r] + 1'b1 == cpl_size_q[r]) ? '0 : cpl_reserve_q[r] + 1'b1;
    assign reserve_prev = (cpl_reserve_q[r] == '0) ? cpl_size_q[r] - 1'b1 : cpl_reserve_q[r] - 1'b1;
    assign reserve_prev2 = (cpl_reserve_q[r] < DescIdxW'(2))
        ? cpl_reserve_q[r] + cpl_size_q[r] - DescIdxW'(2) : cpl_reserve_q[r] - DescIdxW'(2);

    // Reserve an entry per fetch and give one back per failed fetch or lost record
    always_comb begin
      unique case ({
        fetch, desc_err, record_lost
      })
        3'b100: reserve_step = reserve_next;
        3'b010, 3'b001, 3'b111: reserve_step = reserve_prev;
        3'b011: reserve_step = reserve_prev2;
        default: reserve_step = cpl_reserve_q[r];
      endcase
    end

    // Update control, halt and abort
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        enable_q[r]     <= 1'b0;
        irq_enable_q[r] <= 1'b0;
        halted_q[r]     <= 1'b0;
        abort_q[r]      <= 1'b0;
      end else begin
        abort_q[r] <= abort_take;
        if (write_ctrl) begin
          irq_enable_q[r] <= new_value[CtrlIrqEnable];
          enable_q[r]     <= new_value[CtrlEnable] && !new_value[CtrlAbort];
          if (new_value[CtrlEnable] && !new_value[CtrlAbort]) begin
            halted_q[r] <= 1'b0;
          end
        end

        // Halt on an abort, which a halted ring ignores
        if (abort_take) begin
          halted_q[r] <= 1'b1;
        end
        if (error_halt) begin
          enable_q[r] <= 1'b0;
          halted_q[r] <= 1'b1;
        end
      end
    end

    // Update ring geometry and pointers
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        desc_base_q[r]   <= '0;
        desc_size_q[r]   <= '0;
        desc_tail_q[r]   <= '0;
        desc_head_q[r]   <= '0;
        cpl_base_q[r]    <= '0;
        cpl_size_q[r]    <= '0;
        cpl_head_q[r]    <= '0;
        cpl_tail_q[r]    <= '0;
        cpl_reserve_q[r] <= '0;
      end else begin
        if (write_config && (ring_offset == RingDescBaseLo)) begin
          desc_base_q[r][31:DescAlign] <= new_value[31:DescAlign];
        end
        if (write_config && (ring_offset == RingDescBaseHi)) begin
          desc_base_q[r][63:32] <= new_value;
        end
        if (write_config && (ring_offset == RingCplBaseLo)) begin
          cpl_base_q[r][31:CplAlign] <= new_value[31:CplAlign];
        end
        if (write_config && (ring_offset == RingCplBaseHi)) begin
          cpl_base_q[r][63:32] <= new_value;
        end

        // Track the descriptor ring
        if (fetch) begin
          desc_head_q[r] <= desc_head_next;
        end
        if (write_ring && (ring_offset == RingDescTail)) begin
          desc_tail_q[r] <= new_value[DescIdxW-1:0];
        end

        // Restart the pointers at slot 0 when a ring is resized
        if (write_config && (ring_offset == RingDescSize)) begin
          desc_size_q[r] <= new_value[DescIdxW-1:0];
          desc_head_q[r] <= '0;
          desc_tail_q[r] <= '0;
        end

        // Track the completion queue
        if (record_ok) begin
          cpl_tail_q[r] <= cpl_tail_next;
        end
        if (write_ring && (ring_offset == RingCplHead)) begin
          cpl_head_q[r] <= new_value[DescIdxW-1:0];
        end

        cpl_reserve_q[r] <= reserve_step;

        if (write_config && (ring_offset == RingCplSize)) begin
          cpl_size_q[r]    <= new_value[DescIdxW-1:0];
          cpl_head_q[r]    <= '0;
          cpl_tail_q[r]    <= '0;
          cpl_reserve_q[r] <= '0;
        end
      end
    end

    // Register fetch eligibility. It lags the pointers by a cycle, which is safe because the
    // fetch engine spends at least four cycles on one descriptor before it picks again.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cpl_full_q[r] <= 1'b1;
        pending_q[r]  <= 1'b0;
      end else begin
        cpl_full_q[r] <= (reserve_next == cpl_head_q[r]) || (cpl_size_q[r] < DescIdxW'(2));
        pending_q[r]  <= (desc_head_q[r] != desc_tail_q[r]) && (desc_size_q[r] != '0);
      end
    end

    assign ring_ready_o[r] = enable_q[r] && !halted_q[r] && pending_q[r] && !cpl_full_q[r];

    // Set interrupt status over a clear in the same cycle
    always_comb begin
      irq_set            = '0;
      irq_set[IrqDone]   = record_ok && record_irq_i;
      irq_set[IrqError]  = record_bad || error_halt;
      irq_set[IrqHalted] = error_halt || abort_take;
      irq_clear          = '0;
      if (write_ring && (ring_offset == RingIrqStatus) && apb_req_i.pstrb[0]) begin
        irq_clear = apb_req_i.pwdata[IrqBits-1:0];
      end
    end

    // Record interrupt status and the latest error
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        irq_status_q[r] <= '0;
        err_status_q[r] <= '0;
        err_index_q[r]  <= '0;
        err_bag_q[r]    <= '0;
        err_pos_q[r]    <= '0;
      end else begin
        irq_status_q[r] <= (irq_status_q[r] & ~irq_clear) | irq_set;
        if (record_lost) begin
          err_status_q[r] <= StatusWriteError;
          err_index_q[r]  <= record_i.desc_index;
          err_bag_q[r]    <= '0;
          err_pos_q[r]    <= '0;
        end else if (desc_err) begin
          err_status_q[r] <= StatusReadError;
          err_index_q[r]  <= desc_err_index_i;
          err_bag_q[r]    <= '0;
          err_pos_q[r]    <= '0;
        end else if (record_bad) begin
          err_status_q[r] <= record_i.status;
          err_index_q[r]  <= record_i.desc_index;
          err_bag_q[r]    <= record_i.error_bag;
          err_pos_q[r]    <= record_i.error_pos;
        end
      end
    end

    assign irq_o[r] = irq_enable_q[r] && (irq_status_q[r] != '0);

    // Select ring read data
    always_comb begin
      unique case (ring_offset)
        RingCtrl:       ring_rdata[r] = {29'b0, irq_enable_q[r], 1'b0, enable_q[r]};
        RingStatus:     ring_rdata[r] = {30'b0, ring_busy_i[r] || pending_q[r], halted_q[r]};
        RingDescBaseLo: ring_rdata[r] = {desc_base_q[r][31:DescAlign], DescAlign'(0)};
        RingDescBaseHi: ring_rdata[r] = desc_base_q[r][63:32];
        RingDescSize:   ring_rdata[r] = 32'(desc_size_q[r]);
        RingDescTail:   ring_rdata[r] = 32'(desc_tail_q[r]);
        RingDescHead:   ring_rdata[r] = 32'(desc_head_q[r]);
        RingCplBaseLo:  ring_rdata[r] = {cpl_base_q[r][31:CplAlign], CplAlign'(0)};
        RingCplBaseHi:  ring_rdata[r] = cpl_base_q[r][63:32];
        RingCplSize:    ring_rdata[r] = 32'(cpl_size_q[r]);
        RingCplHead:    ring_rdata[r] = 32'(cpl_head_q[r]);
        RingCplTail:    ring_rdata[r] = 32'(cpl_tail_q[r]);
        RingIrqStatus:  ring_rdata[r] = 32'(irq_status_q[r]);
        RingErrStatus:  ring_rdata[r] = {err_index_q[r], 8'b0, err_status_q[r]};
        RingErrBag:     ring_rdata[r] = err_bag_q[r];
        default:        ring_rdata[r] = err_pos_q[r];
      endcase
    end

    assign desc_base_o[r] = {desc_base_q[r], DescAlign'(0)};
    assign desc_head_o[r] = desc_head_q[r];
    assign cpl_base_o[r]  = {cpl_base_q[r], CplAlign'(0)};
    assign cpl_tail_o[r]  = cpl_tail_q[r];
  end

  assign abort_o = abort_q;

  // Decode the global page: identity, cache control, pin windows and counters
  logic [      7:0] global_offset;
  logic             cache_ctrl_sel;
  logic             cache_cmd_sel;
  logic             pin_sel;
  logic             cnt_sel;
  logic [PortW-1:0] group_sel;
  logic [      3:0] group_offset;

  assign global_offset = {apb_req_i.paddr[7:2], 2'b00};
  assign cache_ctrl_sel = (global_offset == RegCacheCtrl[7:0]);
  assign cache_cmd_sel = (global_offset == RegCacheCmd[7:0]);
  assign pin_sel = (global_offset[7:6] == RegPinBase[7:6]);
  assign cnt_sel = (global_offset[7:6] == RegCacheCntBase[7:6]);
  assign group_sel = global_offset[5:4];
  assign group_offset = global_offset[3:0];
  assign global_mapped = (global_offset <= RegBuild2[7:0]) || cache_ctrl_sel || cache_cmd_sel
      || pin_sel || (cnt_sel && (group_offset <= CacheCntOverflows));

  // Cache enable and pin windows
  logic                             cache_write;
  logic [          31:0]            global_old;
  logic [          31:0]            global_new;
  logic                             cache_enable_q;
  logic [PinWindows-1:0]            pin_enable_q;
  logic [PinWindows-1:0][AddrW-1:6] pin_base_q;
  logic [PinWindows-1:0][     31:0] pin_lines_q;
  logic                             invalidate_q;
  logic                             unpin_q;
  logic                             clear_q;

  assign cache_write = write && global_page;
  assign global_new  = (global_old & ~strobe_mask) | (apb_req_i.pwdata & strobe_mask);

  // Merge byte strobes into the old value
  always_comb begin
    global_old = '0;
    if (cache_ctrl_sel) begin
      global_old = 32'(cache_enable_q);
    end else if (pin_sel) begin
      unique case (group_offset)
        PinBaseLo: global_old = {pin_base_q[group_sel][31:6], 6'b0};
        PinBaseHi: global_old = pin_base_q[group_sel][63:32];
        PinLines:  global_old = pin_lines_q[group_sel];
        default:   global_old = 32'(pin_enable_q[group_sel]);
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_enable_q <= 1'b0;
      pin_enable_q   <= '0;
      pin_base_q     <= '0;
      pin_lines_q    <= '0;
    end else begin
      if (cache_write && cache_ctrl_sel) begin
        cache_enable_q <= global_new[CacheCtrlEnable];
      end
      for (int w = 0; w < PinWindows; w++) begin
        if (cache_write && pin_sel && (group_sel == PortW'(w))) begin
          unique case (group_offset)
            PinBaseLo: pin_base_q[w][31:6] <= global_new[31:6];
            PinBaseHi: pin_base_q[w][63:32] <= global_new;
            PinLines:  pin_lines_q[w] <= global_new;
            default:   pin_enable_q[w] <= global_new[0];
          endcase
        end
      end
    end
  end

  // Pulse cache commands for one cycle. Clearing the enable also invalidates, so lines
  // filled before it can never hit after a later enable.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      invalidate_q <= 1'b0;
      unpin_q      <= 1'b0;
      clear_q      <= 1'b0;
    end else begin
      invalidate_q <= (cache_write && cache_cmd_sel && global_new[CacheCmdInvalidate])
          || (cache_write && cache_ctrl_sel && cache_enable_q && !global_new[CacheCtrlEnable])
          || start_invalidate_i;
      unpin_q <= cache_write && cache_cmd_sel && global_new[CacheCmdUnpin];
      clear_q <= cache_write && cache_cmd_sel && global_new[CacheCmdClear];
    end
  end

  always_comb begin
    cache_ctrl_o.enable = cache_enable_q;
    for (int w = 0; w < PinWindows; w++) begin
      cache_ctrl_o.pin[w].enable = pin_enable_q[w];
      cache_ctrl_o.pin[w].base   = pin_base_q[w];
      cache_ctrl_o.pin[w].lines  = pin_lines_q[w];
    end
  end

  assign cache_cmd_o = '{invalidate: invalidate_q, unpin: unpin_q, clear: clear_q};

  // Select a port's counter, 0 for a port or a cache the build lacks
  logic [31:0] cnt_rdata;

  always_comb begin
    cnt_rdata = '0;
    for (int p = 0; p < Cfg.ports; p++) begin
      if (Cfg.cache_lines != 0 && group_sel == PortW'(p)) begin
        unique case (group_offset)
          CacheCntLookups: cnt_rdata = cache_cnt_i[p].lookups;
          CacheCntHits:    cnt_rdata = cache_cnt_i[p].hits;
          default:         cnt_rdata = cache_cnt_i[p].pin_overflows;
        endcase
      end
    end
  end

  // Capture read data in every selected cycle. The access phase then returns the value sampled
  // one cycle earlier, so no access needs a wait state. The capture flop has no reset, because
  // an access that spans the reset release must return the registers' reset values.
  logic [31:0] global_rdata;
  logic [31:0] rdata_q;

  always_comb begin
    global_rdata = '0;
    if (pin_sel) begin
      global_rdata = global_old;
    end else if (cnt_sel) begin
      global_rdata = cnt_rdata;
    end else begin
      unique case (global_offset)
        RegId[7:0]: global_rdata = IdValue;
        RegVersion[7:0]: global_rdata = VersionValue;
        RegBuild0[7:0]:
        global_rdata = {8'(Cfg.jobs), 8'(Cfg.lanes), 8'(Cfg.reducers), 8'(Cfg.ports)};
        RegBuild1[7:0]: global_rdata = {15'b0, Cfg.training, 16'(Cfg.reads)};
        RegIrqSummary[7:0]: global_rdata = 32'(irq_o);
        RegBuild2[7:0]: global_rdata = 32'(16'(Cfg.cache_lines));
        RegCacheCtrl[7:0]: global_rdata = 32'(cache_enable_q);
        default: global_rdata = '0;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (apb_req_i.psel) begin
      if (!mapped) begin
        rdata_q <= '0;
      end else if (ring_page) begin
        rdata_q <= ring_rdata[ring_sel];
      end else begin
        rdata_q <= global_rdata;
      end
    end
  end

  // Drive PREADY from the synchronized reset, so an access that spans the release completes in
  // the first cycle after it
  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = rst_ni;
    apb_rsp_o.prdata  = rdata_q;
    apb_rsp_o.pslverr = access && !mapped;
  end

`ifndef SYNTHESIS
  // Flag resized rings for order checks in the parent
  logic [Rings-1:0] resized;

  for (genvar r = 0; r < Rings; r++) begin : g_resized
    assign resized[r] = g_ring[r].write_config && (ring_offset == RingDescSize);
  end

  // Accept nothing in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !apb_rsp_o.pready);

  // Check the master side of APB4
  a_apb_enable_selected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel);
  a_apb_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable);
  a_apb_stable_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !(apb_req_i.penable && apb_rsp_o.pready)
      |=> $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ));

  // Check no wait states once out of reset
  a_apb_no_wait :
  assert property (@(posedge clk_i) rst_ni |-> apb_rsp_o.pready);

  // Invalidate whenever the cache enable clears, and keep the command register write-only
  a_disable_invalidates :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(cache_enable_q) |-> invalidate_q);
  a_cmd_reads_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && global_page && cache_cmd_sel |=> rdata_q == '0);
  a_cache_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access && global_page && (global_offset inside {8'h18, 8'h1C, 8'h28, 8'h3C, 8'h8C, 8'hC0})
      |-> apb_rsp_o.pslverr);

  // Keep pointers inside their rings
  for (genvar r = 0; r < Rings; r++) begin : g_ring_checks
    a_desc_head_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        desc_size_q[r] != '0 |-> desc_head_q[r] < desc_size_q[r]);
    a_cpl_tail_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cpl_size_q[r] != '0 |-> cpl_tail_q[r] < cpl_size_q[r]);
    a_fetch_only_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fetch_valid_i && fetch_ring_i == RingW'(r) |-> enable_q[r] && !halted_q[r]);
    a_reserve_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cpl_size_q[r] != '0 |-> cpl_reserve_q[r] < cpl_size_q[r]);

    // Abort only a ring that is not halted yet
    a_abort_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) abort_o[r] |-> halted_q[r] && !$past(
        halted_q[r]
    ));
  end
`endif

endmodule
