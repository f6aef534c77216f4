// Hot-row cache data and read response path

module cur_cache_data #(
    parameter cur_pkg::cfg_t Cfg        = cur_pkg::CfgDefault,
    parameter int unsigned   HitDepth   = 64,
    parameter int unsigned   SetW       = $clog2(Cfg.cache_lines / cur_pkg::CacheWays),
    parameter int unsigned   BurstLines = 64,
    parameter int unsigned   RecordW    = 1 + SetW + 3 * BurstLines,
    parameter int unsigned   CountW     = $clog2(BurstLines + 1)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // queued hits from the lookup
    input  logic                                  entry_push_i,
    input  logic            [           SetW-1:0] entry_set_i,
    input  logic            [                1:0] entry_way_i,
    input  logic            [cur_pkg::RowIdW-1:0] entry_id_i,
    input  logic                                  entry_last_i,
    input  logic                                  decision_push_i,
    input  logic                                  decision_miss_i,
    input  logic            [         CountW-1:0] decision_count_i,
    output logic                                  entry_done_o,
    // record of each read sent to memory
    input  logic                                  record_open_i,
    input  logic                                  record_write_i,
    input  logic            [cur_pkg::RowIdW-1:0] record_id_i,
    input  logic            [        RecordW-1:0] record_i,
    // memory R channel
    input  logic                                  mem_r_valid_i,
    output logic                                  mem_r_ready_o,
    input  cur_pkg::row_r_t                       mem_r_i,
    // reorder buffer R channel
    output logic                                  rob_r_valid_o,
    output cur_pkg::row_r_t                       rob_r_o,
    // line state
    output logic                                  fill_o,
    output logic            [           SetW-1:0] fill_set_o,
    output logic            [                1:0] fill_way_o,
    output logic                                  fill_ok_o,
    output logic            [cur_pkg::RowIdW-1:0] fill_id_o,
    output logic                                  release_o,
    output logic            [           SetW-1:0] release_set_o,
    output logic            [                1:0] release_way_o,
    // counter event
    output logic                                  hit_beat_o
);

  import cur_pkg::*;

  localparam int unsigned Ids = 1 << RowIdW;
  localparam int unsigned BeatW = $clog2(BurstLines);
  localparam int unsigned LineIndexW = SetW + 2;

  typedef struct packed {
    logic [SetW-1:0]   set;
    logic [1:0]        way;
    logic [RowIdW-1:0] id;
    logic              last;
  } entry_t;

  typedef struct packed {
    logic              miss;
    logic [CountW-1:0] count;
  } decision_t;

  // Queued hits and the decision of their bursts
  entry_t                 entry_in;
  entry_t                 entry_head;
  logic                   entry_valid;
  logic                   entry_in_ready;
  logic                   entry_pop;
  decision_t              decision_in;
  decision_t              decision_head;
  logic                   decision_valid;
  logic                   decision_in_ready;
  logic                   decision_pop;
  logic      [CountW-1:0] popped_q;

  assign entry_in.set      = entry_set_i;
  assign entry_in.way      = entry_way_i;
  assign entry_in.id       = entry_id_i;
  assign entry_in.last     = entry_last_i;
  assign decision_in.miss  = decision_miss_i;
  assign decision_in.count = decision_count_i;

  cur_fifo #(
      .data_t(entry_t),
      .Depth (HitDepth)
  ) u_entry_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (entry_push_i),
      .in_ready_o (entry_in_ready),
      .in_data_i  (entry_in),
      .out_valid_o(entry_valid),
      .out_ready_i(entry_pop),
      .out_data_o (entry_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Leave the fill level open because the lookup holds credits for every entry
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  cur_fifo #(
      .data_t(decision_t),
      .Depth (HitDepth)
  ) u_decision_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (decision_push_i),
      .in_ready_o (decision_in_ready),
      .in_data_i  (decision_in),
      .out_valid_o(decision_valid),
      .out_ready_i(decision_pop),
      .out_data_o (decision_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Leave the fill level open because every decision has an entry
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Choose the source of the next beat. Memory beats go first, because the reorder buffer waits
  // for its oldest read, which is most often a miss, while a hit is usually younger. A hit that
  // has waited HitPatience cycles takes the next slot, so neither source starves. Both sources
  // reach the data RAM two cycles after the choice and the reorder buffer four cycles after it,
  // so each choice owns one RAM cycle and one output cycle.
  localparam int unsigned HitPatience = 16;
  localparam int unsigned WaitW = $clog2(HitPatience + 1);

  logic             hit_ready;
  logic             release_ready;
  logic             beat_held;
  logic             hit_grant;
  logic             mem_grant;
  logic             hit_turn;
  logic [WaitW-1:0] hit_wait_q;

  assign hit_ready     = entry_valid && decision_valid && !decision_head.miss;
  assign release_ready = entry_valid && decision_valid && decision_head.miss;
  assign hit_turn      = hit_ready && hit_wait_q == WaitW'(HitPatience);
  assign mem_r_ready_o = rst_ni && !hit_turn && !beat_held;
  assign mem_grant     = mem_r_valid_i && mem_r_ready_o;
  assign hit_grant     = hit_ready && !mem_grant;
  assign entry_pop     = hit_grant || release_ready;
  assign decision_pop  = entry_pop && (popped_q + CountW'(1) == decision_head.count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_wait_q <= '0;
      popped_q   <= '0;
    end else begin
      if (!hit_ready || hit_grant) begin
        hit_wait_q <= '0;
      end else begin
        hit_wait_q <= hit_wait_q + 1'b1;
      end
      if (decision_pop) begin
        popped_q <= '0;
      end else if (entry_pop) begin
        popped_q <= popped_q + CountW'(1);
      end
    end
  end

  // Hold the beats of reads that went to memory before their record was written. The flag is
  // selected by the beat's ID straight from the port, so RREADY depends on RID.
  logic [Ids-1:0] open_q;

  assign beat_held = mem_r_valid_i && open_q[mem_r_i.id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      if (record_open_i) begin
        open_q[record_id_i] <= 1'b1;
      end
      if (record_write_i) begin
        open_q[record_id_i] <= 1'b0;
      end
    end
  end

  // Stage 1: find the line a memory beat fills from its read's record
  logic   [RecordW-1:0] record;
  logic   [  BeatW-1:0] beat_count_q [Ids];
  logic                 s1_mem_q;
  logic                 s1_hit_q;
  logic                 s1_release_q;
  entry_t               s1_entry_q;
  row_r_t               s1_r_q;

  cur_ram_1r1w #(
      .Words(Ids),
      .Width(RecordW)
  ) u_record_ram (
      .clk_i       (clk_i),
      .write_i     (record_write_i),
      .write_addr_i(record_id_i),
      .wdata_i     (record_i),
      .read_i      (mem_grant),
      .read_addr_i (mem_r_i.id),
      .rdata_o     (record)
  );

  logic                       record_fill;
  logic [      SetW-1:0]      record_start;
  logic [BurstLines-1:0][2:0] record_ways;
  logic [     BeatW-1:0]      s1_beat;
  logic [           2:0]      s1_way;

  assign {record_fill, record_start, record_ways} = record;
  assign s1_beat = beat_count_q[s1_r_q.id];
  assign s1_way = record_ways[s1_beat];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Ids; i++) begin
        beat_count_q[i] <= '0;
      end
    end else if (s1_mem_q) begin
      beat_count_q[s1_r_q.id] <= s1_r_q.last ? '0 : s1_beat + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_mem_q     <= 1'b0;
      s1_hit_q     <= 1'b0;
      s1_release_q <= 1'b0;
    end else begin
      s1_mem_q     <= mem_grant;
      s1_hit_q     <= hit_grant;
      s1_release_q <= release_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_grant) begin
      s1_r_q <= mem_r_i;
    end
    if (entry_pop) begin
      s1_entry_q <= entry_head;
    end
  end

  // Stage 2: one data RAM access, and the state change of the line
  logic                  s2_mem_q;
  logic                  s2_fill_q;
  logic                  s2_hit_q;
  logic                  s2_release_q;
  logic   [    SetW-1:0] s2_fill_set_q;
  logic   [         1:0] s2_fill_way_q;
  entry_t                s2_entry_q;
  row_r_t                s2_r_q;
  logic   [RowDataW-1:0] ram_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_mem_q     <= 1'b0;
      s2_fill_q    <= 1'b0;
      s2_hit_q     <= 1'b0;
      s2_release_q <= 1'b0;
    end else begin
      s2_mem_q     <= s1_mem_q;
      s2_fill_q    <= s1_mem_q && record_fill && s1_way[2];
      s2_hit_q     <= s1_hit_q;
      s2_release_q <= s1_release_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_mem_q) begin
      s2_r_q        <= s1_r_q;
      s2_fill_set_q <= record_start + SetW'(s1_beat);
      s2_fill_way_q <= s1_way[1:0];
    end
    if (s1_hit_q || s1_release_q) begin
      s2_entry_q <= s1_entry_q;
    end
  end

  cur_ram_1p #(
      .Words(1 << LineIndexW),
      .Width(RowDataW)
  ) u_data_ram (
      .clk_i  (clk_i),
      .req_i  (s2_hit_q || (s2_fill_q && s2_r_q.resp == AxiRespOkay)),
      .write_i(s2_fill_q),
      .addr_i (s2_fill_q ? {s2_fill_set_q, s2_fill_way_q} : {s2_entry_q.set, s2_entry_q.way}),
      .wdata_i(s2_r_q.data),
      .rdata_o(ram_rdata)
  );

  assign fill_o        = s2_fill_q;
  assign fill_set_o    = s2_fill_set_q;
  assign fill_way_o    = s2_fill_way_q;
  assign fill_ok_o     = s2_r_q.resp == AxiRespOkay;
  assign fill_id_o     = s2_r_q.id;
  assign release_o     = s2_hit_q || s2_release_q;
  assign release_set_o = s2_entry_q.set;
  assign release_way_o = s2_entry_q.way;
  assign entry_done_o  = release_o;
  assign hit_beat_o    = s2_hit_q;

  // Stage 3: read data back, then register the beat for the reorder buffer
  logic   s3_mem_q;
  logic   s3_hit_q;
  row_r_t s3_r_q;
  logic   out_valid_q;
  row_r_t out_r_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_mem_q    <= 1'b0;
      s3_hit_q    <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      s3_mem_q    <= s2_mem_q;
      s3_hit_q    <= s2_hit_q;
      out_valid_q <= s3_mem_q || s3_hit_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_mem_q) begin
      s3_r_q <= s2_r_q;
    end else if (s2_hit_q) begin
      s3_r_q      <= '0;
      s3_r_q.id   <= s2_entry_q.id;
      s3_r_q.last <= s2_entry_q.last;
      s3_r_q.resp <= AxiRespOkay;
    end
    if (s3_mem_q || s3_hit_q) begin
      out_r_q <= s3_r_q;
      if (s3_hit_q) begin
        out_r_q.data <= ram_rdata;
      end
    end
  end

  assign rob_r_valid_o = out_valid_q;
  assign rob_r_o       = out_r_q;

`ifndef SYNTHESIS
  a_entry_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_push_i |-> entry_in_ready);

  a_decision_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decision_push_i |-> decision_in_ready);

  a_entry_decided :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_pop |-> decision_valid && (decision_head.miss ||
      entry_head.last == (popped_q + CountW'(1) == decision_head.count)));

  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(mem_grant && hit_grant));

  a_one_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s3_mem_q && s3_hit_q));

  a_one_ram_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s2_hit_q && s2_fill_q));

  a_mem_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_r_valid_i && !mem_r_ready_o |=> mem_r_valid_i && $stable(
      mem_r_i
  ));

  a_mem_r_fair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_turn |=> !hit_turn);

  a_open_then_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(record_open_i && record_write_i));

  // A memory beat is used only while its read's record is written and its last beat not taken
  logic [Ids-1:0] recorded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recorded_q <= '0;
    end else begin
      if (mem_grant && mem_r_i.last) begin
        recorded_q[mem_r_i.id] <= 1'b0;
      end
      if (record_write_i) begin
        recorded_q[record_id_i] <= 1'b1;
      end
    end
  end

  a_record_before_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_grant |-> recorded_q[mem_r_i.id]);

  a_record_not_reused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_write_i |-> !recorded_q[record_id_i]);

  a_hit_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hit_ready |-> ##[0:HitPatience] hit_grant);

`endif

endmodule
