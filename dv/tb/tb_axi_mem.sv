// AXI4 memory model

module tb_axi_mem #(
    parameter int unsigned IdW      = 8,
    parameter int unsigned DataW    = 512,
    parameter bit          RowPort  = 1'b1,
    parameter bit          HasWrite = 1'b0,
    parameter int unsigned Port     = 0,
    parameter bit          RreadyHigh = 1'b1,
    parameter string       Name     = "mem"
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               ar_valid_i,
    output logic               ar_ready_o,
    input  logic [    IdW-1:0] ar_id_i,
    input  logic [       63:0] ar_addr_i,
    input  logic [        7:0] ar_len_i,
    input  logic [        2:0] ar_size_i,
    input  logic [        1:0] ar_burst_i,
    output logic               r_valid_o,
    output logic [    IdW-1:0] r_id_o,
    output logic [  DataW-1:0] r_data_o,
    output logic [        1:0] r_resp_o,
    output logic               r_last_o,
    input  logic               r_ready_i,
    input  logic               aw_valid_i,
    output logic               aw_ready_o,
    input  logic [    IdW-1:0] aw_id_i,
    input  logic [       63:0] aw_addr_i,
    input  logic [        7:0] aw_len_i,
    input  logic [        2:0] aw_size_i,
    input  logic [        1:0] aw_burst_i,
    input  logic               w_valid_i,
    output logic               w_ready_o,
    input  logic [  DataW-1:0] w_data_i,
    input  logic [DataW/8-1:0] w_strb_i,
    input  logic               w_last_i,
    output logic               b_valid_o,
    output logic [    IdW-1:0] b_id_o,
    output logic [        1:0] b_resp_o,
    input  logic               b_ready_i
);
  import tb_mem_pkg::*;

  localparam int unsigned BusBytes = DataW / 8;
  localparam int unsigned BusSize = $clog2(BusBytes);
  localparam int unsigned ReleaseCycles = 16;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  typedef struct {
    int unsigned      tag;
    logic [IdW-1:0]   id;
    addr_t            addr;
    int unsigned      len;
    int unsigned      beat;
    longint           due;
    longint           taken;
    longint           written;
    logic [DataW-1:0] data [$];
  } burst_t;

  typedef struct {
    logic [IdW-1:0] id;
    addr_t          addr;
    int unsigned    len;
  } wr_t;

  typedef struct {
    logic [DataW-1:0]    data;
    logic [BusBytes-1:0] strb;
    logic                last;
  } wbeat_t;

  typedef struct {
    logic [IdW-1:0] id;
    logic [1:0]     resp;
    longint         due;
    bit             with_response;
    longint         visible;
    int unsigned    tag;
  } bresp_t;

  typedef struct {
    int unsigned         tag;
    addr_t               addr;
    logic [DataW-1:0]    data;
    logic [BusBytes-1:0] strb;
  } staged_t;

  burst_t      reads          [     $];
  wr_t         writes         [     $];
  wbeat_t      wbeats         [     $];
  bresp_t      bresps         [     $];
  staged_t     staged         [     $];
  int unsigned next_write = 0;
  longint      cycle = 0;
  int unsigned next_tag = 0;
  int unsigned cur_tag = 0;
  int unsigned since_reset;
  longint      picked = 0;
  bit          seen           [1<<IdW];

  // Index in reads of the burst whose beat is on the bus. Reads only shrink when a burst retires
  // or in reset, so the index stays valid until that beat is taken; the tag is checked anyway
  int unsigned cur_idx = 0;

  // Outstanding reads of each ID
  int unsigned id_reads       [1<<IdW];

  // No read is due before this cycle: the least due cycle of the reads, or less
  longint      due_floor = 0;

  // Draws taken from each keyed stream since the last MEMKEY command
  typedef enum int unsigned {
    DrawLatency,
    DrawPick,
    DrawWrite
  } draw_t;
  longint unsigned draws[3] = '{0, 0, 0};
  int unsigned     epoch = 0;

  function automatic longint unsigned draw(draw_t kind);
    if (epoch != timing_epoch) begin
      epoch = timing_epoch;
      draws = '{0, 0, 0};
    end
    draws[kind]++;
    return keyed_draw({32'(RowPort), 16'(Port), 16'(kind)}, draws[kind]);
  endfunction

  // Draw from low to high, from the keyed stream or from the simulator's own
  function automatic int unsigned draw_range(draw_t kind, int unsigned high, int unsigned low);
    if (!keyed_timing) return $urandom_range(high, low);
    return low + int'(draw(kind) % (longint'(high) - low + 1));
  endfunction

  // Beat address of an INCR burst
  function automatic addr_t beat_addr(addr_t addr, int unsigned beat);
    if (beat == 0) return addr;
    return (addr & ~addr_t'(BusBytes - 1)) + addr_t'(beat * BusBytes);
  endfunction

  function automatic logic [DataW-1:0] bus_data(addr_t addr);
    line_t line;
    line = read_line(addr);
    if (DataW == LineBytes * 8) return line[DataW-1:0];
    return line[8*((addr%LineBytes)&~(BusBytes-1))+:DataW];
  endfunction

  function automatic void check_burst(string kind, addr_t addr, int unsigned len, int unsigned size,
                                      int unsigned burst);
    addr_t aligned;
    if (size != BusSize)
      fail($sformatf("%s %s: size %0d, expected %0d", Name, kind, size, BusSize));
    if (burst != AxiBurstIncr)
      fail($sformatf("%s %s: burst type %0d is not INCR", Name, kind, burst));
    aligned = addr & ~addr_t'(BusBytes - 1);
    if ((aligned % 4096) + (len + 1) * BusBytes > 4096)
      fail($sformatf("%s %s: burst at %h of %0d beats crosses 4 KB", Name, kind, addr, len + 1));
    if (RowPort && len > 63)
      fail($sformatf("%s %s: length %0d over 64 beats", Name, kind, len + 1));
    if (addr % BusBytes != 0)
      fail($sformatf("%s %s: address %h not aligned to the bus", Name, kind, addr));
  endfunction

  // Write the staged beats of one burst, or of every burst, into memory
  function automatic void apply_staged(int unsigned tag, bit all);
    staged_t keep[$];
    keep.delete();
    foreach (staged[i]) begin
      if (!all && staged[i].tag != tag) begin
        keep.push_back(staged[i]);
        continue;
      end
      for (int unsigned j = 0; j < BusBytes; j++) begin
        if (staged[i].strb[j]) write_byte(staged[i].addr + j, staged[i].data[8*j+:8]);
      end
    end
    staged = keep;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // Keep accepted writes, since the memory is not reset with the block
      apply_staged(0, 1'b1);
      reads.delete();
      foreach (id_reads[i]) id_reads[i] = 0;
      writes.delete();
      wbeats.delete();
      bresps.delete();
      ar_ready_o  <= 1'b0;
      r_valid_o   <= 1'b0;
      aw_ready_o  <= 1'b0;
      w_ready_o   <= 1'b0;
      b_valid_o   <= 1'b0;
      since_reset <= 0;
    end else begin
      cycle = cycle + 1;
      if (since_reset < ReleaseCycles) since_reset <= since_reset + 1;

      // Ready outside reset
      if (RowPort && RreadyHigh && since_reset >= ReleaseCycles && !r_ready_i)
        fail($sformatf("%s: RREADY low", Name));

      // Accept a read
      if (ar_valid_i && ar_ready_o) begin
        burst_t b;
        check_burst("AR", ar_addr_i, ar_len_i, ar_size_i, ar_burst_i);
        if (RowPort) begin
          for (int unsigned i = 0; i < id_reads[ar_id_i]; i++)
            fail($sformatf("%s AR: ID %0d reused while outstanding", Name, ar_id_i));
          ar_line.push_back(ar_addr_i & ~addr_t'(LineBytes - 1));
          ar_lines.push_back(ar_len_i + 1);
          ar_port.push_back(Port);
          ar_cycle.push_back(now);
        end
        b.tag  = next_tag;
        b.id   = ar_id_i;
        b.addr = ar_addr_i;
        b.len  = ar_len_i;
        b.beat = 0;
        b.due  = cycle + draw_range(DrawLatency, lat_max, lat_min) + extra_latency(ar_addr_i) +
                 range_latency(ar_addr_i);
        b.taken = now;
        b.data.delete();

        // Keep the last write to a line of the read, judged at its first beat
        b.written = -1;
        if (RowPort && line_written.size() != 0) begin
          for (int unsigned k = 0; k <= ar_len_i; k++) begin
            addr_t line;
            line = beat_addr(ar_addr_i, k) & ~addr_t'(LineBytes - 1);
            if (line_written.exists(line) && line_written[line] > b.written)
              b.written = line_written[line];
          end
        end

        // Take every beat's data now
        if (RowPort && read_at_ar) begin
          for (int unsigned k = 0; k <= ar_len_i; k++) begin
            b.data.push_back(bus_data(beat_addr(ar_addr_i, k)));
          end
        end
        if (read_order == 1) b.due = (b.due | 127) + 1;
        next_tag++;
        if (reads.size() == 0 || b.due < due_floor) due_floor = b.due;
        id_reads[b.id]++;
        reads.push_back(b);
      end
      ar_ready_o <= !gap(ar_gap);
      if (!RowPort && idx_ar_gap != 0 && gap(idx_ar_gap)) ar_ready_o <= 1'b0;

      // Retire the beat on the bus
      if (r_valid_o && r_ready_i) begin
        int unsigned first;
        first = cur_idx < reads.size() && reads[cur_idx].tag == cur_tag ? cur_idx : 0;
        for (int unsigned i = first; i < reads.size(); i++) begin
          if (reads[i].tag == cur_tag) begin
            if (RowPort) begin
              addr_t  line;
              longint taken;
              line = beat_addr(reads[i].addr, reads[i].beat) & ~addr_t'(LineBytes - 1);
              taken = reads[i].data.size() != 0 ? reads[i].taken : picked;
              if (line_written.exists(line) && line_written[line] > taken) stale_beats[Port]++;
              served[Port]++;
              served_line.push_back(line);
              served_port.push_back(Port);
              served_cycle.push_back(now);

              // Count a read with a line written inside its lookup. A miss leaves at its first
              // line that is not valid, so its lookup ends between the AR and ARLEN cycles after
              // it, and no later than its first beat. Only the part of the lookup's ARLEN + 7
              // cycles before that latest end which also precedes the AR is sure to be inside it.
              if (reads[i].beat == 0 && reads[i].written >= 0 &&
                  reads[i].written + reads[i].len + 7 >= (now < reads[i].taken + reads[i].len ?
                                                          now : reads[i].taken + reads[i].len))
                written_in_lookup[Port]++;
            end
            reads[i].beat++;
            if (reads[i].beat > reads[i].len) begin
              id_reads[reads[i].id]--;
              reads.delete(i);
            end
            break;
          end
        end
      end

      // Pick the next beat among the oldest burst of each ID. Before the least due cycle no read
      // is due and the pick is empty, so the reads are only looked at from that cycle on
      if (!r_valid_o || r_ready_i) begin
        int unsigned pick[$];
        pick.delete();
        if (reads.size() != 0 && due_floor <= cycle) begin
          foreach (seen[i]) seen[i] = 1'b0;
          foreach (reads[i]) begin
            if (!seen[reads[i].id] && reads[i].due <= cycle) pick.push_back(i);
            seen[reads[i].id] = 1'b1;
          end

          // None due: wait for the least due cycle
          if (pick.size() == 0) begin
            due_floor = reads[0].due;
            foreach (reads[i]) if (reads[i].due < due_floor) due_floor = reads[i].due;
          end
        end
        if (read_order == 1) begin
          int unsigned even[$];
          even.delete();
          foreach (pick[j]) if (reads[pick[j]].tag % 2 == 0) even.push_back(pick[j]);
          if (even.size() != 0) pick = even;
        end
        if (pick.size() != 0 && !gap(r_gap)) begin
          int unsigned k;
          addr_t a;
          k = pick[draw_range(DrawPick, pick.size() - 1, 0)];
          a = beat_addr(reads[k].addr, reads[k].beat);
          cur_tag <= reads[k].tag;
          cur_idx <= k;
          picked <= now;
          r_valid_o <= 1'b1;
          r_id_o <= reads[k].id;
          r_data_o <= reads[k].data.size() != 0 ? reads[k].data[reads[k].beat] : bus_data(a);
          r_resp_o <= is_error(a & ~addr_t'(BusBytes - 1), BusBytes) ? 2'b10 : 2'b00;
          r_last_o <= reads[k].beat == reads[k].len;
        end else begin
          r_valid_o <= 1'b0;
        end
      end

      // Write channel
      if (HasWrite) begin
        if (aw_valid_i && aw_ready_o) begin
          wr_t w;
          check_burst("AW", aw_addr_i, aw_len_i, aw_size_i, aw_burst_i);
          w.id   = aw_id_i;
          w.addr = aw_addr_i;
          w.len  = aw_len_i;
          writes.push_back(w);
        end
        if (w_valid_i && w_ready_o) begin
          wbeat_t wb;
          wb.data = w_data_i;
          wb.strb = w_strb_i;
          wb.last = w_last_i;
          wbeats.push_back(wb);
        end
        aw_ready_o <= !gap(w_gap);
        w_ready_o  <= !gap(w_gap);

        // Stage a complete write until its response
        if (writes.size() != 0 && wbeats.size() > writes[0].len) begin
          bresp_t br;
          bit err;
          err = 1'b0;
          for (int unsigned k = 0; k <= writes[0].len; k++) begin
            addr_t a;
            a = beat_addr(writes[0].addr, k) & ~addr_t'(BusBytes - 1);
            if (wbeats[0].last != (k == writes[0].len))
              fail($sformatf("%s W: WLAST wrong on beat %0d of %0d", Name, k, writes[0].len + 1));
            if (is_error(a, BusBytes)) err = 1'b1;
            else
              staged.push_back('{tag: next_write, addr: a, data: wbeats[0].data,
                               strb: wbeats[0].strb});
            void'(wbeats.pop_front());
          end
          br.id = writes[0].id;
          br.resp = err ? 2'b10 : 2'b00;
          br.tag = next_write;
          br.due = cycle + draw_range(DrawWrite, 20, 1);
          br.with_response = draw_range(DrawWrite, 1, 0) == 1;
          br.visible = cycle + draw_range(DrawWrite, br.due - cycle, 0);
          next_write++;
          bresps.push_back(br);
          void'(writes.pop_front());
        end

        // Make staged writes visible at their cycle
        foreach (bresps[i]) begin
          if (!bresps[i].with_response && bresps[i].visible == cycle)
            apply_staged(bresps[i].tag, 1'b0);
        end

        // Write response, with its data in memory
        if (!b_valid_o || b_ready_i) begin
          if (bresps.size() != 0 && bresps[0].due <= cycle && !gap(w_gap)) begin
            if (bresps[0].with_response || bresps[0].visible > cycle)
              apply_staged(bresps[0].tag, 1'b0);
            b_valid_o <= 1'b1;
            b_id_o <= bresps[0].id;
            b_resp_o <= bresps[0].resp;
            void'(bresps.pop_front());
          end else begin
            b_valid_o <= 1'b0;
          end
        end
      end
    end
  end

  // Request channels hold until accepted
  property p_hold(valid, ready, payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_ar_hold :
  assert property (p_hold(
      ar_valid_i, ar_ready_o, {ar_id_i, ar_addr_i, ar_len_i, ar_size_i, ar_burst_i}
  ))
  else fail($sformatf("%s: AR changed before ARREADY", Name));

  a_aw_hold :
  assert property (p_hold(
      aw_valid_i, aw_ready_o, {aw_id_i, aw_addr_i, aw_len_i, aw_size_i, aw_burst_i}
  ))
  else fail($sformatf("%s: AW changed before AWREADY", Name));

  a_w_hold :
  assert property (p_hold(w_valid_i, w_ready_o, {w_data_i, w_strb_i, w_last_i}))
  else fail($sformatf("%s: W changed before WREADY", Name));

  // No request while in reset
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !ar_valid_i && !aw_valid_i && !w_valid_i && !r_ready_i && !(HasWrite && b_ready_i))
  else fail($sformatf("%s: request valid in reset", Name));

endmodule
