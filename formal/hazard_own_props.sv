// Hazard table ownership properties

// The checker reads the table's own busy and parked bits besides its ports, and its file is
// named for the proof rather than the module.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off DECLFILENAME */
module cur_hazard_own_props #(
    parameter int unsigned Entries = cur_pkg::HazardEntries,
    parameter int unsigned Places = cur_pkg::ParkedEntries,
    parameter int unsigned IndexW = cur_pkg::IndexW,
    parameter int unsigned OrdinalW = 8,
    parameter bit Ordinals = 1'b1,
    parameter int unsigned DataW = OrdinalW,
    localparam int unsigned EntryW = $clog2(Entries),
    localparam int unsigned CountW = $clog2(Places + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               in_valid_i,
    input logic               in_ready_o,
    input logic [ IndexW-1:0] in_index_i,
    input logic [  DataW-1:0] in_data_i,
    input logic               out_valid_o,
    input logic               out_ready_i,
    input logic [ EntryW-1:0] out_entry_o,
    input logic [  DataW-1:0] out_data_o,
    input logic               release_valid_i,
    input logic [ EntryW-1:0] release_entry_i,
    input logic [ CountW-1:0] parked_o,
    input logic [Entries-1:0] busy_q,
    input logic [Entries-1:0] parked_q,
    input logic               stage_valid_q,
    input logic [ EntryW-1:0] stage_entry_q
);

  localparam int unsigned HeldW = CountW + 2;

  // Entry of an index by the hashing rule: the index modulo a primitive polynomial over GF(2),
  // which is the parity of the index for two entries
  function automatic logic [EntryW-1:0] entry_of(logic [IndexW-1:0] index);
    logic [  EntryW:0] polynomial;
    logic [  EntryW:0] power;
    logic [EntryW-1:0] entry;
    case (EntryW)
      1: polynomial = (EntryW + 1)'('b11);
      2: polynomial = (EntryW + 1)'('b111);
      3: polynomial = (EntryW + 1)'('b1011);
      8: polynomial = (EntryW + 1)'('h11d);
      default: polynomial = '0;
    endcase
    power = (EntryW + 1)'(1);
    entry = '0;
    for (int unsigned b = 0; b < IndexW; b++) begin
      if (index[b]) entry ^= power[EntryW-1:0];
      power = power << 1;
      if (power[EntryW]) power ^= polynomial;
    end
    return entry;
  endfunction

  logic              in_fire;
  logic              out_fire;
  logic [EntryW-1:0] in_entry;

  assign in_fire  = in_valid_i && in_ready_o;
  assign out_fire = out_valid_o && out_ready_i;
  assign in_entry = entry_of(in_index_i);

  // Per entry: indices taken, indices handed out, and whether a handed-out index owns it
  logic [Entries-1:0][OrdinalW-1:0] taken_q;
  logic [Entries-1:0][OrdinalW-1:0] given_q;
  logic [Entries-1:0]               owned_q;
  logic [  HeldW-1:0]               held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      given_q <= '0;
      owned_q <= '0;
      held_q  <= '0;
    end else begin
      if (in_fire) begin
        taken_q[in_entry] <= taken_q[in_entry] + 1'b1;
      end
      if (out_fire) begin
        given_q[out_entry_o] <= given_q[out_entry_o] + 1'b1;
      end
      if (release_valid_i) begin
        owned_q[release_entry_i] <= 1'b0;
      end
      if (out_fire) begin
        owned_q[out_entry_o] <= 1'b1;
      end
      held_q <= held_q + HeldW'(in_fire) - HeldW'(out_fire);
    end
  end

  // Indices inside the table: the table stage, the parked store and the output register
  logic [HeldW-1:0] held;

  assign held = HeldW'(stage_valid_q) + HeldW'(parked_o) + HeldW'(out_valid_o);

  // Properties
  logic p_one_owner;
  logic p_oldest;
  logic p_conserved;
  logic p_free_empty;
  logic p_parked_busy;
  logic p_owner_busy;
  logic p_release_owned;

  assign p_one_owner = !out_fire || !owned_q[out_entry_o];
  assign p_oldest = !Ordinals || !out_fire || (out_data_o[OrdinalW-1:0] == given_q[out_entry_o]);
  assign p_conserved = held_q == held;
  assign p_parked_busy = (parked_q & ~busy_q) == '0;
  assign p_owner_busy = (owned_q & ~busy_q) == '0;
  assign p_release_owned = !release_valid_i || owned_q[release_entry_i];

  always_comb begin
    p_free_empty = 1'b1;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (!busy_q[e] && (taken_q[e] - given_q[e] !=
                         OrdinalW'(stage_valid_q && (stage_entry_q == EntryW'(e))))) begin
        p_free_empty = 1'b0;
      end
    end
  end

`ifdef FORMAL
  // Environment: reset once, a stable input, ordinals as data, and releases of owned entries
  logic              reset_done = 1'b0;
  logic              in_wait_q = 1'b0;
  logic [IndexW-1:0] in_index_q;

  always @(posedge clk_i) begin
    reset_done <= 1'b1;
    in_wait_q  <= rst_ni && in_valid_i && !in_ready_o;
    in_index_q <= in_index_i;
  end

  always @(*) begin
    assume (rst_ni == reset_done);
    if (in_wait_q) begin
      assume (in_valid_i && in_index_i == in_index_q);
    end
    if (in_valid_i) begin
      assume (in_data_i[OrdinalW-1:0] == taken_q[in_entry]);
    end
    assume (p_release_owned);
  end

  // Properties
  always @(posedge clk_i) begin
    if (rst_ni) begin
      a_one_owner : assert (p_one_owner);
      a_oldest : assert (p_oldest);
      a_conserved : assert (p_conserved);
      a_free_empty : assert (p_free_empty);
      a_parked_busy : assert (p_parked_busy);
      a_owner_busy : assert (p_owner_busy);
    end
  end

  // Reachability of the interesting cases
  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_store_full : cover (parked_o == CountW'(Places));
      c_woken : cover (out_fire && given_q[out_entry_o] == OrdinalW'(2));
      c_hold :
      cover (stage_valid_q && release_valid_i && release_entry_i == stage_entry_q &&
                      busy_q[stage_entry_q]);
    end
  end
`else
  // Properties
  a_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_one_owner);
  a_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_oldest);
  a_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_conserved);
  a_free_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_free_empty);
  a_parked_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_parked_busy);
  a_owner_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_owner_busy);
  a_release_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_release_owned);
`endif

endmodule
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */

`ifdef FORMAL
// Hazard table under proof at a small size: by default two entries of a 3-bit index, so the
// entry is the parity of the index, and three places
module cur_hazard_own_formal #(
    parameter  int unsigned Entries = 2,
    parameter  int unsigned Places  = 3,
    parameter  int unsigned IndexW  = 3,
    localparam int unsigned EntryW  = $clog2(Entries),
    localparam int unsigned CountW  = $clog2(Places + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              in_valid_i,
    input logic [IndexW-1:0] in_index_i,
    input logic [       3:0] in_data_i,
    input logic              out_ready_i,
    input logic              release_valid_i,
    input logic [EntryW-1:0] release_entry_i
);

  logic              in_ready;
  logic              out_valid;
  logic [EntryW-1:0] out_entry;
  logic [       3:0] out_data;
  logic [CountW-1:0] parked;

  cur_update_hazard #(
      .Entries(Entries),
      .Places (Places),
      .IndexW (IndexW),
      .data_t (logic [3:0])
  ) u_hazard (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid_i),
      .in_ready_o     (in_ready),
      .in_index_i     (in_index_i),
      .in_data_i      (in_data_i),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready_i),
      .out_entry_o    (out_entry),
      .out_data_o     (out_data),
      .out_woken_o    (),
      .release_valid_i(release_valid_i),
      .release_entry_i(release_entry_i),
      .parked_o       (parked),
      .idle_o         ()
  );

  cur_hazard_own_props #(
      .Entries (Entries),
      .Places  (Places),
      .IndexW  (IndexW),
      .OrdinalW(4),
      .DataW   (4)
  ) u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid_i),
      .in_ready_o     (in_ready),
      .in_index_i     (in_index_i),
      .in_data_i      (in_data_i),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready_i),
      .out_entry_o    (out_entry),
      .out_data_o     (out_data),
      .release_valid_i(release_valid_i),
      .release_entry_i(release_entry_i),
      .parked_o       (parked),
      .busy_q         (u_hazard.busy_q),
      .parked_q       (u_hazard.parked_q),
      .stage_valid_q  (u_hazard.stage_valid_q),
      .stage_entry_q  (u_hazard.stage_entry_q)
  );

endmodule
`endif
