// Row-hazard table

module cur_update_hazard #(
    parameter  int unsigned Entries = cur_pkg::HazardEntries,
    parameter  int unsigned Places  = cur_pkg::ParkedEntries,
    parameter  int unsigned IndexW  = cur_pkg::IndexW,
    parameter  type         data_t  = logic,
    localparam int unsigned EntryW  = $clog2(Entries),
    localparam int unsigned PlaceW  = (Places > 1) ? $clog2(Places) : 1,
    localparam int unsigned CountW  = $clog2(Places + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  logic  [IndexW-1:0] in_index_i,
    input  data_t              in_data_i,
    output logic               out_valid_o,
    input  logic               out_ready_i,
    output logic  [EntryW-1:0] out_entry_o,
    output data_t              out_data_o,
    output logic               out_woken_o,
    input  logic               release_valid_i,
    input  logic  [EntryW-1:0] release_entry_i,
    output logic  [CountW-1:0] parked_o,
    output logic               idle_o
);

  localparam int unsigned WakeW = EntryW + PlaceW;

  // Low terms of a primitive polynomial of degree EntryW
  function automatic logic [EntryW-1:0] taps_of(int unsigned width);
    case (width)
      1: return EntryW'('h1);
      2, 3, 4, 6: return EntryW'('h3);
      5: return EntryW'('h5);
      7: return EntryW'('h9);
      8: return EntryW'('h1d);
      9: return EntryW'('h11);
      default: return EntryW'('h9);
    endcase
  endfunction

  localparam logic [EntryW-1:0] Taps = taps_of(EntryW);

  // Hash the index to the remainder of its division by the polynomial, a CRC without initial
  // value or final inversion. This spreads row strides of 2^n + 1 and 2^n - 1 (257, 4,097,
  // 65,535), which a fold of the index bytes would put on one entry.
  function automatic logic [EntryW-1:0] entry_of(logic [IndexW-1:0] index);
    logic [EntryW-1:0] remainder;
    logic              carry;
    remainder = '0;
    for (int b = IndexW - 1; b >= 0; b--) begin
      carry     = remainder[EntryW-1];
      remainder = (remainder << 1) | EntryW'(index[b]);
      if (carry) begin
        remainder ^= Taps;
      end
    end
    return remainder;
  endfunction

  // Find the index bits that feed each remainder bit, by hashing each index bit alone. The hash
  // is linear, so each remainder bit is the parity of its own bits, which synthesis builds as a
  // balanced tree. The loop above came out as one long chain of gates.
  typedef logic [EntryW-1:0][IndexW-1:0] masks_t;

  function automatic masks_t masks_of();
    masks_t            masks;
    logic [EntryW-1:0] remainder;
    masks = '0;
    for (int b = 0; b < IndexW; b++) begin
      remainder = entry_of(IndexW'(1) << b);
      for (int e = 0; e < EntryW; e++) begin
        masks[e][b] = remainder[e];
      end
    end
    return masks;
  endfunction

  localparam masks_t Masks = masks_of();

  function automatic logic [EntryW-1:0] hash_of(logic [IndexW-1:0] index);
    logic [EntryW-1:0] hash;
    for (int e = 0; e < EntryW; e++) begin
      hash[e] = ^(index & Masks[e]);
    end
    return hash;
  endfunction

  // Table and parked store
  logic  [Entries-1:0]             busy_q;
  logic  [Entries-1:0]             parked_q;
  logic  [Entries-1:0][PlaceW-1:0] head_q;
  logic  [Entries-1:0][PlaceW-1:0] tail_q;
  logic  [ Places-1:0][PlaceW-1:0] next_q;
  logic  [ Places-1:0]             free_q;
  logic  [ CountW-1:0]             used_q;
  logic  [ PlaceW-1:0]             free_place;

  // Table stage
  logic                            stage_valid_q;
  logic  [ EntryW-1:0]             stage_entry_q;
  data_t                           stage_data_q;
  logic                            stage_hold;
  logic                            stage_full;
  logic                            stage_claim;
  logic                            stage_park;
  logic                            stage_go;

  // Wake path and output register
  logic                            wake_push;
  logic                            wake_room;
  logic  [  WakeW-1:0]             wake_in;
  logic                            wake_valid;
  logic  [  WakeW-1:0]             wake_head;
  logic                            wake_pop;
  logic                            read_valid_q;
  logic  [ EntryW-1:0]             read_entry_q;
  logic  [ PlaceW-1:0]             read_place_q;
  data_t                           read_data;
  logic                            read_move;
  logic                            out_valid_q;
  logic  [ EntryW-1:0]             out_entry_q;
  data_t                           out_data_q;
  logic                            out_woken_q;
  logic                            out_load;
  logic                            out_free;
  logic  [ PlaceW-1:0]             release_head;

  // Pick the lowest free place
  always_comb begin
    free_place = '0;
    for (int p = Places - 1; p >= 0; p--) begin
      if (free_q[p]) free_place = PlaceW'(p);
    end
  end

  // Decide the table stage. An index whose entry is released in this cycle waits one cycle,
  // because the busy bit it sees is about to change and a park would land on a freed entry.
  assign stage_full = (used_q == CountW'(Places));
  assign stage_hold = release_valid_i && (release_entry_i == stage_entry_q);
  assign out_free = !out_valid_q || out_ready_i;
  assign stage_claim = stage_valid_q && !stage_hold && !stage_full && !busy_q[stage_entry_q] &&
      out_free && !read_valid_q;
  assign stage_park = stage_valid_q && !stage_hold && !stage_full && busy_q[stage_entry_q];
  assign stage_go = stage_claim || stage_park;
  assign in_ready_o = !stage_valid_q || stage_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_entry_q <= '0;
    end else if (in_ready_o) begin
      stage_valid_q <= in_valid_i;
      if (in_valid_i) begin
        stage_entry_q <= hash_of(in_index_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      stage_data_q <= in_data_i;
    end
  end

  // Hand a released entry to its oldest parked index
  assign release_head = head_q[release_entry_i];
  assign wake_push    = release_valid_i && parked_q[release_entry_i];
  assign wake_in      = {release_entry_i, release_head};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      parked_q <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      next_q   <= '0;
    end else begin
      if (release_valid_i) begin
        if (!parked_q[release_entry_i]) begin
          busy_q[release_entry_i] <= 1'b0;
        end else if (release_head == tail_q[release_entry_i]) begin
          parked_q[release_entry_i] <= 1'b0;
        end else begin
          head_q[release_entry_i] <= next_q[release_head];
        end
      end

      if (stage_claim) begin
        busy_q[stage_entry_q] <= 1'b1;
      end

      if (stage_park) begin
        tail_q[stage_entry_q] <= free_place;
        if (parked_q[stage_entry_q]) begin
          next_q[tail_q[stage_entry_q]] <= free_place;
        end else begin
          parked_q[stage_entry_q] <= 1'b1;
          head_q[stage_entry_q]   <= free_place;
        end
      end
    end
  end

  // Count places. A woken index keeps its place until its data has been read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      used_q <= '0;
    end else begin
      if (stage_park) begin
        free_q[free_place] <= 1'b0;
      end
      if (read_move) begin
        free_q[read_place_q] <= 1'b1;
      end
      used_q <= used_q + CountW'(stage_park) - CountW'(read_move);
    end
  end

  cur_ram_1r1w #(
      .Words(Places),
      .Width($bits(data_t))
  ) u_places (
      .clk_i       (clk_i),
      .write_i     (stage_park),
      .write_addr_i(free_place),
      .wdata_i     (stage_data_q),
      .read_i      (wake_pop),
      .read_addr_i (wake_head[PlaceW-1:0]),
      .rdata_o     (read_data)
  );

  // Queue woken indices. The queue cannot overflow because every queued place is held.
  cur_fifo #(
      .data_t(logic [WakeW-1:0]),
      .Depth (Places)
  ) u_wake (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wake_push),
      .in_ready_o (wake_room),
      .in_data_i  (wake_in),
      .out_valid_o(wake_valid),
      .out_ready_i(wake_pop),
      .out_data_o (wake_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Read the woken index's data, then pass it to the output ahead of new claims
  assign read_move = read_valid_q && out_free;
  assign wake_pop  = wake_valid && (!read_valid_q || read_move);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_entry_q <= '0;
      read_place_q <= '0;
    end else if (!read_valid_q || read_move) begin
      read_valid_q <= wake_valid;
      if (wake_valid) begin
        read_entry_q <= wake_head[WakeW-1:PlaceW];
        read_place_q <= wake_head[PlaceW-1:0];
      end
    end
  end

  // Output register
  assign out_load = read_move || stage_claim;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_entry_q <= '0;
      out_woken_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= out_load;
      if (read_move) begin
        out_entry_q <= read_entry_q;
        out_woken_q <= 1'b1;
      end else if (stage_claim) begin
        out_entry_q <= stage_entry_q;
        out_woken_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free && read_move) begin
      out_data_q <= read_data;
    end else if (out_free && stage_claim) begin
      out_data_q <= stage_data_q;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_entry_o = out_entry_q;
  assign out_data_o  = out_data_q;
  assign out_woken_o = out_woken_q;
  assign parked_o    = used_q;
  assign idle_o      = !stage_valid_q && (busy_q == '0);

`ifndef SYNTHESIS
  initial assert (Entries >= 2 && Entries <= 1024 && (Entries & (Entries - 1)) == 0);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_entry_o
  ) && $stable(
      out_data_o
  ));

  a_release_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_i |-> busy_q[release_entry_i]);

  a_wake_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wake_push |-> wake_room);

  a_park_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_park |-> free_q[free_place]);

  a_used_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q == CountW'(Places - $countones(
      free_q
  )));

  a_parked_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (parked_q & ~busy_q) == '0);

  a_stage_full_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_full |-> !stage_go);

  a_hash_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> hash_of(in_index_i) == entry_of(in_index_i));
`endif

endmodule
