// Merge tree

module cur_merge #(
    parameter cur_pkg::cfg_t Cfg = cur_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input cur_pkg::job_t [Cfg.jobs-1:0] job_table_i,
    input logic adm_valid_i,
    output logic adm_ready_o,
    input cur_pkg::adm_t adm_i,
    input logic skip_valid_i,
    output logic skip_ready_o,
    input logic [cur_pkg::WinW-1:0] skip_win_i,
    input logic [Cfg.reducers-1:0] drain_valid_i,
    output logic [Cfg.reducers-1:0] drain_ready_o,
    input cur_pkg::drain_t [Cfg.reducers-1:0] drain_i,
    input logic [Cfg.reducers-1:0][Cfg.lanes*cur_pkg::FpW-1:0] drain_data_i,
    output logic win_free_o,
    output logic [15:0] blocks_freed_o,
    output logic pooled_valid_o,
    input logic pooled_ready_i,
    output cur_pkg::pooled_t pooled_o,
    output logic [Cfg.lanes*cur_pkg::FpW-1:0] pooled_data_o
);

  import cur_pkg::*;

  localparam int unsigned R = Cfg.reducers;
  localparam int unsigned LineBits = Cfg.lanes * FpW;
  localparam int unsigned Blocks = merge_blocks(Cfg);
  localparam int unsigned BlkW = $clog2(Blocks);
  localparam int unsigned Window = Cfg.window;
  localparam int unsigned RedIdxW = (R > 1) ? $clog2(R) : 1;

  // Drain result kept per window entry until the entry is processed
  typedef struct packed {
    logic                empty;
    logic [BlkW-1:0]     head;
    logic [BlkW-1:0]     tail;
    logic [InChunkW-1:0] count;
    status_e             status;
    logic [InChunkW-1:0] error_pos;
    logic                zeroed;
  } result_t;

  // Admission record without its window index
  typedef struct packed {
    logic [JobW-1:0]   job;
    logic [BagW-1:0]   bag;
    logic [ChunkW-1:0] chunk;
    logic [ChunkW-1:0] chunks;
    status_e           status;
    logic [31:0]       error_pos;
  } record_t;

  localparam int unsigned ResultW = $bits(result_t);
  localparam int unsigned RecordW = $bits(record_t);

  // Window pointers carry a wrap bit
  logic      [    WinW:0] adm_count_q;
  logic      [    WinW:0] fetch_count_q;
  logic      [Window-1:0] done_q;
  logic      [Window-1:0] skipped_q;
  adm_kind_e              kind_q        [Window];

  // Admission records
  record_t                adm_record;
  record_t                head_record;
  logic                   adm_fire;
  logic                   fetch_go;

  assign adm_ready_o = 1'b1;
  assign skip_ready_o = 1'b1;
  assign adm_fire = adm_valid_i;
  assign adm_record = '{
          job: adm_i.job,
          bag: adm_i.bag,
          chunk: adm_i.chunk,
          chunks: adm_i.chunks,
          status: adm_i.status,
          error_pos: adm_i.error_pos
      };

  cur_ram_1r1w #(
      .Words(Window),
      .Width(RecordW)
  ) u_record_ram (
      .clk_i       (clk_i),
      .write_i     (adm_fire),
      .write_addr_i(adm_i.win),
      .wdata_i     (adm_record),
      .read_i      (fetch_go),
      .read_addr_i (fetch_count_q[WinW-1:0]),
      .rdata_o     (head_record)
  );

  always_ff @(posedge clk_i) begin
    if (adm_fire) begin
      kind_q[adm_i.win] <= adm_i.kind;
    end
  end

  // Select one drain line a cycle
  logic   [       R-1:0] drain_grant;
  logic   [ RedIdxW-1:0] drain_pick;
  logic                  drain_take;
  logic                  held_valid_q;
  logic   [    RedW-1:0] held_reducer_q;
  drain_t                held_q;
  logic   [LineBits-1:0] held_data_q;
  logic                  held_fire;
  logic                  store_ready;
  logic   [    BlkW-1:0] store_head;
  logic   [    BlkW-1:0] store_tail;

  assign drain_take = !held_valid_q || held_fire;

  cur_rr_arb #(
      .N(R)
  ) u_drain_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (drain_valid_i),
      .advance_i(drain_take),
      .grant_o  (drain_grant),
      .index_o  (drain_pick)
  );

  assign drain_ready_o = drain_take ? drain_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (drain_take) begin
      held_valid_q <= (drain_valid_i != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_take && (drain_valid_i != '0)) begin
      held_reducer_q <= RedW'(drain_pick);
      held_q         <= drain_i[drain_pick];
      held_data_q    <= drain_data_i[drain_pick];
    end
  end

  // Drain results by window entry
  result_t drain_result;
  result_t head_result;
  logic    result_write;

  assign result_write = held_fire && held_q.last;
  assign drain_result = '{
          empty: held_q.empty,
          head: store_head,
          tail: store_tail,
          count: held_q.count,
          status: held_q.status,
          error_pos: held_q.error_pos,
          zeroed: held_q.zeroed
      };

  cur_ram_1r1w #(
      .Words(Window),
      .Width(ResultW)
  ) u_result_ram (
      .clk_i       (clk_i),
      .write_i     (result_write),
      .write_addr_i(held_q.win),
      .wdata_i     (drain_result),
      .read_i      (fetch_go),
      .read_addr_i (fetch_count_q[WinW-1:0]),
      .rdata_o     (head_result)
  );

  // Fetch the head entry once it is admitted and done
  logic                 head_admitted;
  logic                 head_ready;
  logic      [WinW-1:0] fetch_win;
  logic                 entry_valid_q;
  logic                 entry_skip_q;
  adm_kind_e            entry_kind_q;
  logic                 entry_ready;
  logic                 entry_fire;

  assign fetch_win = fetch_count_q[WinW-1:0];
  assign head_admitted = (adm_count_q != fetch_count_q);
  assign head_ready = head_admitted && ((kind_q[fetch_win] != AdmChunk) || done_q[fetch_win]);
  assign fetch_go = head_ready && (!entry_valid_q || entry_fire);
  assign entry_fire = entry_valid_q && entry_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_count_q   <= '0;
      fetch_count_q <= '0;
      entry_valid_q <= 1'b0;
      done_q        <= '0;
      skipped_q     <= '0;
      win_free_o    <= 1'b0;
    end else begin
      if (adm_fire) begin
        adm_count_q <= adm_count_q + 1'b1;
      end
      if (fetch_go) begin
        fetch_count_q <= fetch_count_q + 1'b1;
      end

      // Record RAMs hold their read data, so a fetched entry is valid on the next cycle
      if (fetch_go) begin
        entry_valid_q <= 1'b1;
      end else if (entry_fire) begin
        entry_valid_q <= 1'b0;
      end

      // Mark done, clear on fetch
      if (result_write) begin
        done_q[held_q.win] <= 1'b1;
      end
      if (skip_valid_i) begin
        done_q[skip_win_i]    <= 1'b1;
        skipped_q[skip_win_i] <= 1'b1;
      end
      if (fetch_go) begin
        done_q[fetch_win]    <= 1'b0;
        skipped_q[fetch_win] <= 1'b0;
      end
      win_free_o <= entry_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_go) begin
      entry_kind_q <= kind_q[fetch_win];
      entry_skip_q <= skipped_q[fetch_win];
    end
  end

  // Block store
  logic [         3:0]               bank_req;
  logic [         3:0]               bank_write;
  logic [         3:0][    BlkW-1:0] bank_addr;
  logic [LineBits-1:0]               bank_wdata;
  logic [         3:0][LineBits-1:0] bank_rdata;
  logic                              walk_req;
  logic [    BlkW-1:0]               walk_addr;
  logic [    BlkW-1:0]               walk_next;
  logic                              splice;
  logic [    BlkW-1:0]               splice_head;
  logic [    BlkW-1:0]               splice_tail;
  logic [      BlkW:0]               splice_blocks;
  logic [        15:0]               credit;

  cur_merge_store #(
      .Cfg(Cfg)
  ) u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dw_valid_i     (held_valid_q),
      .dw_ready_o     (store_ready),
      .dw_reducer_i   (held_reducer_q),
      .dw_line_i      (held_q.line),
      .dw_empty_i     (held_q.empty),
      .dw_data_i      (held_data_q),
      .dw_head_o      (store_head),
      .dw_tail_o      (store_tail),
      .bank_req_i     (bank_req),
      .bank_write_i   (bank_write),
      .bank_addr_i    (bank_addr),
      .bank_wdata_i   (bank_wdata),
      .bank_rdata_o   (bank_rdata),
      .walk_req_i     (walk_req),
      .walk_addr_i    (walk_addr),
      .walk_next_o    (walk_next),
      .splice_i       (splice),
      .splice_head_i  (splice_head),
      .splice_tail_i  (splice_tail),
      .splice_blocks_i(splice_blocks)
  );

  assign held_fire = held_valid_q && store_ready;

  // In-order processor
  cur_merge_proc #(
      .Cfg(Cfg)
  ) u_proc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_table_i       (job_table_i),
      .entry_valid_i     (entry_valid_q),
      .entry_ready_o     (entry_ready),
      .entry_kind_i      (entry_kind_q),
      .entry_job_i       (head_record.job),
      .entry_bag_i       (head_record.bag),
      .entry_chunk_i     (head_record.chunk),
      .entry_chunks_i    (head_record.chunks),
      .entry_end_status_i(head_record.status),
      .entry_end_pos_i   (head_record.error_pos),
      .entry_skip_i      (entry_skip_q),
      .entry_empty_i     (head_result.empty),
      .entry_head_i      (head_result.head),
      .entry_tail_i      (head_result.tail),
      .entry_count_i     (head_result.count),
      .entry_status_i    (head_result.status),
      .entry_error_pos_i (head_result.error_pos),
      .entry_zeroed_i    (head_result.zeroed),
      .bank_req_o        (bank_req),
      .bank_write_o      (bank_write),
      .bank_addr_o       (bank_addr),
      .bank_wdata_o      (bank_wdata),
      .bank_rdata_i      (bank_rdata),
      .walk_req_o        (walk_req),
      .walk_addr_o       (walk_addr),
      .walk_next_i       (walk_next),
      .splice_o          (splice),
      .splice_head_o     (splice_head),
      .splice_tail_o     (splice_tail),
      .splice_blocks_o   (splice_blocks),
      .credit_o          (credit),
      .pooled_valid_o    (pooled_valid_o),
      .pooled_ready_i    (pooled_ready_i),
      .pooled_o          (pooled_o),
      .pooled_data_o     (pooled_data_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocks_freed_o <= '0;
    end else begin
      blocks_freed_o <= credit;
    end
  end

`ifndef SYNTHESIS
  logic [WinW:0] live_entries;
  logic [WinW:0] held_offset;
  logic [WinW:0] skip_offset;

  assign live_entries = adm_count_q - fetch_count_q;
  assign held_offset  = {1'b0, held_q.win - fetch_win};
  assign skip_offset  = {1'b0, skip_win_i - fetch_win};

  initial begin
    assert (Blocks >= MergeStackDepth * MaxDim / (MergeBlockLines * Cfg.lanes))
    else $fatal(1, "merge buffer below the stack minimum");
  end

  // Admissions arrive in window order and never overrun the window
  a_adm_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adm_valid_i |-> adm_i.win == adm_count_q[WinW-1:0]);
  a_adm_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      adm_valid_i |-> live_entries < (WinW + 1)'(Window));

  // A drain or skip completes a live entry that is not yet done
  a_drain_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_write |-> held_offset < live_entries && !done_q[held_q.win]);
  a_skip_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      skip_valid_i |-> skip_offset < live_entries && !done_q[skip_win_i]
      && kind_q[skip_win_i] == AdmChunk);
  a_drain_skip_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_write && skip_valid_i |-> held_q.win != skip_win_i);

  // Every entry is fetched once, and a chunk only once it is done
  a_fetch_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_go |-> kind_q[fetch_win] != AdmChunk || done_q[fetch_win]);

  // Drain handshake and held line
  for (genvar r = 0; r < R; r++) begin : g_drain_assert
    a_drain_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drain_valid_i[r] && !drain_ready_o[r] |=> drain_valid_i[r] && $stable(
        drain_i[r]
    ));
  end
  a_ready_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(drain_ready_o));
`endif

endmodule
