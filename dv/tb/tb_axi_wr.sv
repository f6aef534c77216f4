// AXI4 write memory of the training port

module tb_axi_wr #(
    parameter type req_t      = cur_pkg::wr_axi_req_t,
    parameter type rsp_t      = cur_pkg::wr_axi_rsp_t,
    parameter bit  BreadyHigh = 1'b1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  req_t req_i,
    output rsp_t rsp_o
);
  import tb_mem_pkg::*;

  localparam int unsigned IdW = $bits(req_i.aw.id);
  localparam int unsigned BusBytes = $bits(req_i.w.strb);
  localparam int unsigned BusSize = $clog2(BusBytes);
  localparam int unsigned MaxLen = 63;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned ReleaseCycles = 16;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  typedef struct {
    logic [IdW-1:0] id;
    addr_t          addr;
    int unsigned    len;
    int unsigned    beat;
    logic [1:0]     resp;
  } burst_t;

  typedef struct {
    logic [IdW-1:0] id;
    logic [1:0]     resp;
    longint         due;
    bit             with_response;
    longint         visible;
  } bresp_t;

  typedef struct {
    logic [IdW-1:0]        id;
    addr_t                 line;
    logic [BusBytes*8-1:0] data;
    logic [BusBytes-1:0]   strb;
  } staged_t;

  burst_t      bursts               [     $];
  bresp_t      bresps               [     $];
  staged_t     staged               [     $];
  bit          busy                 [1<<IdW];

  // Staged beats of each ID, so that a burst whose beats are all in memory skips the staged queue
  int unsigned staged_beats         [1<<IdW];

  // Bursts made visible before their response, counted by the cycle that they become visible
  int unsigned visible_at           [longint];

  // No response is due before this cycle: the least due cycle of the responses, or less
  longint      due_floor = 0;
  longint      cycle = 0;
  int unsigned since_reset;

  // Counters for the testbench and bound checkers
  longint      aw_count = 0;
  longint      beat_count = 0;
  longint      b_count = 0;
  longint      err_count = 0;
  longint      early_count = 0;
  int unsigned outstanding = 0;
  int unsigned peak_outstanding = 0;

  // Address span of each burst whose response has not been accepted
  addr_t       span_first           [logic    [IdW-1:0]];
  addr_t       span_last            [logic    [IdW-1:0]];

  // Some outstanding burst touches [first, last]
  function automatic bit outstanding_in(addr_t first, addr_t last);
    foreach (span_first[id]) begin
      if (span_first[id] <= last && first <= span_last[id]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Burst in progress: an AW accepted and its last W beat not yet
  function automatic bit mid_burst();
    return bursts.size() != 0;
  endfunction

  function automatic void check_aw(logic [IdW-1:0] id, addr_t addr, int unsigned len,
                                   int unsigned size, int unsigned burst);
    if (size != BusSize) fail($sformatf("write port AW: size %0d, expected %0d", size, BusSize));
    if (burst != AxiBurstIncr) fail($sformatf("write port AW: burst type %0d is not INCR", burst));
    if (addr % BusBytes != 0)
      fail($sformatf("write port AW: address %h not a multiple of %0d", addr, BusBytes));
    if (len > MaxLen)
      fail($sformatf("write port AW: length %0d over %0d beats", len + 1, MaxLen + 1));
    if ((addr % PageBytes) + (len + 1) * BusBytes > PageBytes)
      fail($sformatf("write port AW: burst at %h of %0d beats crosses 4 KB", addr, len + 1));
    if (busy[id]) fail($sformatf("write port AW: ID %0d reused while outstanding", id));
  endfunction

  // Hold one W beat until its burst becomes visible, unless its line answers with an error, and
  // return the response
  function automatic logic [1:0] stage_beat(logic [IdW-1:0] id, addr_t line,
                                            logic [BusBytes*8-1:0] data, logic [BusBytes-1:0] strb);
    logic [1:0] resp;
    resp = write_resp(line);
    // Allow a beat without strobes only while reads can fail, because only a row write that
    // holds bytes of a failed read sends such beats
    if (strb == '0 && err_lo.size() == 0)
      fail($sformatf("write port W: beat at %h has no strobe", line));
    if (resp != 2'b00) return resp;
    staged_beats[id]++;
    staged.push_back('{id: id, line: line, data: data, strb: strb});
    return resp;
  endfunction

  // Write the staged beats of one burst, or of every burst, into memory
  function automatic void apply_staged(logic [IdW-1:0] id, bit all);
    staged_t keep[$];
    if (!all && staged_beats[id] == 0) return;
    keep.delete();
    foreach (staged[i]) begin
      if (!all && staged[i].id != id) begin
        keep.push_back(staged[i]);
        continue;
      end
      for (int unsigned j = 0; j < BusBytes; j++) begin
        if (staged[i].strb[j]) write_byte(staged[i].line + j, staged[i].data[8*j+:8]);
      end
      line_written[staged[i].line] = now;
      if (!wr_touched.exists(staged[i].line)) wr_touched[staged[i].line] = '0;
      wr_touched[staged[i].line] |= staged[i].strb;
      staged_beats[staged[i].id]--;
    end
    staged = keep;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // Keep accepted beats, since the memory is not reset with the block
      apply_staged('0, 1'b1);
      bursts.delete();
      bresps.delete();
      foreach (busy[i]) busy[i] = 1'b0;
      span_first.delete();
      span_last.delete();
      outstanding = 0;
      rsp_o       <= '0;
      since_reset <= 0;
    end else begin
      cycle = cycle + 1;
      if (since_reset < ReleaseCycles) since_reset <= since_reset + 1;
      if (BreadyHigh && since_reset >= ReleaseCycles && !req_i.b_ready) fail("write port: BREADY low");

      // Retire the response on the bus, which frees its ID
      if (rsp_o.b_valid && req_i.b_ready) begin
        busy[rsp_o.b.id] = 1'b0;
        span_first.delete(rsp_o.b.id);
        span_last.delete(rsp_o.b.id);
        b_count++;
        outstanding--;
      end

      // Accept a burst
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        burst_t b;
        check_aw(req_i.aw.id, req_i.aw.addr, req_i.aw.len, req_i.aw.size, req_i.aw.burst);
        b.id = req_i.aw.id;
        b.addr = req_i.aw.addr;
        b.len = req_i.aw.len;
        b.beat = 0;
        b.resp = 2'b00;
        busy[b.id] = 1'b1;
        span_first[b.id] = b.addr;
        span_last[b.id] = b.addr + addr_t'((b.len + 1) * BusBytes - 1);
        bursts.push_back(b);
        aw_count++;
        outstanding++;
        if (outstanding > peak_outstanding) peak_outstanding = outstanding;
      end

      // Check that WVALID waits for its AW, which may be accepted in the same cycle
      if (req_i.w_valid && bursts.size() == 0) fail("write port W: WVALID before its AW");

      // Accept a data beat of the oldest burst
      if (req_i.w_valid && rsp_o.w_ready) begin
        beat_count++;
        if (bursts.size() != 0) begin
          logic [1:0] resp;
          resp = stage_beat(
            bursts[0].id,
            bursts[0].addr + addr_t'(bursts[0].beat * BusBytes),
            req_i.w.data,
            req_i.w.strb
          );
          if (bursts[0].resp == 2'b00) bursts[0].resp = resp;
          if (req_i.w.last != (bursts[0].beat == bursts[0].len))
            fail($sformatf(
                 "write port W: WLAST %b on beat %0d of %0d at %h",
                 req_i.w.last,
                 bursts[0].beat + 1,
                 bursts[0].len + 1,
                 bursts[0].addr
                 ));
          if (req_i.w.last || bursts[0].beat == bursts[0].len) begin
            bresp_t r;
            r.id = bursts[0].id;
            r.resp = bursts[0].resp;
            r.due = cycle + $urandom_range(wr_b_max, wr_b_min) + write_extra_latency(bursts[0].addr);

            // Make the data visible with the response, or at a random cycle before it
            r.with_response = $urandom_range(1, 0) == 1;
            r.visible = cycle + $urandom_range(r.due - cycle, 0);
            if (!r.with_response) early_count++;
            if (r.resp != 2'b00) err_count++;
            if (!r.with_response) visible_at[r.visible]++;
            if (bresps.size() == 0 || r.due < due_floor) due_floor = r.due;
            bresps.push_back(r);
            void'(bursts.pop_front());
          end else begin
            bursts[0].beat++;
          end
        end
      end
      rsp_o.aw_ready <= !gap(wr_aw_gap);
      rsp_o.w_ready  <= !gap(wr_w_gap);

      // Apply bursts whose visible cycle has come, looking at the responses only in such a cycle
      if (visible_at.exists(cycle)) begin
        visible_at.delete(cycle);
        foreach (bresps[i]) begin
          if (!bresps[i].with_response && bresps[i].visible == cycle)
            apply_staged(bresps[i].id, 1'b0);
        end
      end

      // Return a due response, in any order, with its data in memory. Before the least due cycle
      // no response is due, so the responses are only looked at from that cycle on
      if (!rsp_o.b_valid || req_i.b_ready) begin
        int unsigned due[$];
        due.delete();
        if (bresps.size() != 0 && due_floor <= cycle) begin
          foreach (bresps[i]) if (bresps[i].due <= cycle) due.push_back(i);

          // None due: wait for the least due cycle
          if (due.size() == 0) begin
            due_floor = bresps[0].due;
            foreach (bresps[i]) if (bresps[i].due < due_floor) due_floor = bresps[i].due;
          end
        end
        if (due.size() != 0) begin
          int unsigned k;
          k = due[$urandom_range(due.size()-1, 0)];
          if (bresps[k].with_response || bresps[k].visible > cycle)
            apply_staged(bresps[k].id, 1'b0);
          rsp_o.b_valid <= 1'b1;
          rsp_o.b.id    <= bresps[k].id;
          rsp_o.b.resp  <= bresps[k].resp;
          bresps.delete(k);
        end else begin
          rsp_o.b_valid <= 1'b0;
        end
      end
    end
  end

  final begin
    if (aw_count != 0)
      $display(
          "TB: write port: %0d bursts, %0d of them visible before their response",
          aw_count,
          early_count
      );
  end

  // Request channels hold until accepted
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.aw_valid && !rsp_o.aw_ready |=> req_i.aw_valid && $stable(
      req_i.aw
  ))
  else fail("write port: AW changed before AWREADY");

  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.w_valid && !rsp_o.w_ready |=> req_i.w_valid && $stable(
      req_i.w
  ))
  else fail("write port: W changed before WREADY");

  // No request while in reset
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !req_i.aw_valid && !req_i.w_valid && !req_i.b_ready)
  else fail("write port: request valid in reset");

endmodule
