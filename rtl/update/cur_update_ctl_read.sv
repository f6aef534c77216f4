// Update read merge

module cur_update_ctl_read (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  halt_i,
    input  logic                  [            cur_pkg::JobW-1:0] job_i,
    input  logic                                                  bf16_i,
    input  logic                  [            cur_pkg::DimW-1:0] dim_i,
    input  logic                                                  grad_valid_i,
    output logic                                                  grad_ready_o,
    input  cur_pkg::rd_t                                          grad_i,
    input  logic                                                  row_valid_i,
    output logic                                                  row_pop_o,
    input  logic                                                  row_drop_i,
    input  logic                  [            cur_pkg::HazW-1:0] row_entry_i,
    input  logic                  [           cur_pkg::AddrW-1:0] row_addr_i,
    input  logic                  [cur_update_pkg::GradSlotW-1:0] row_slot_i,
    input  logic                  [             cur_pkg::FpW-1:0] row_scale_i,
    input  logic                  [             cur_pkg::FpW-1:0] row_rate_i,
    input  logic                                                  state_valid_i,
    output logic                                                  state_pop_o,
    output logic                                                  state_fire_o,
    input  logic                  [            cur_pkg::HazW-1:0] state_entry_i,
    input  logic                  [           cur_pkg::AddrW-1:0] state_addr_i,
    output logic                                                  ctx_valid_o,
    input  logic                                                  ctx_ready_i,
    output cur_update_pkg::rctx_t                                 ctx_o,
    output logic                                                  rd_valid_o,
    input  logic                                                  rd_ready_i,
    output cur_pkg::rd_t                                          rd_o,
    output logic                                                  piece_o
);

  import cur_pkg::*;
  import cur_update_pkg::*;

  localparam int unsigned PageBits = 12;
  localparam int unsigned BeatBits = 6;
  localparam int unsigned SrcGrad = 0;
  localparam int unsigned SrcRow = 1;
  localparam int unsigned SrcState = 2;

  // Split row reads at the 4 KB page end
  logic [WrBytesW-1:0] read_bytes;
  logic [  PageBits:0] end_byte;
  logic                page_cross;
  logic [BeatBits-1:0] first_beat;
  logic [BeatBits-1:0] end_beat;
  logic                piece_q;
  rd_t                 row_rd;
  rd_t                 state_rd;

  assign read_bytes = bf16_i ? WrBytesW'({dim_i, 1'b0}) : WrBytesW'({dim_i, 2'b00});
  assign end_byte   = {1'b0, row_addr_i[PageBits-1:0]} + (PageBits + 1)'(read_bytes - 1'b1);
  assign page_cross = end_byte[PageBits];
  assign first_beat = row_addr_i[PageBits-1:BeatBits];
  assign end_beat   = end_byte[PageBits-1:BeatBits];

  always_comb begin
    row_rd            = '0;
    row_rd.kind       = RdRow;
    row_rd.slot       = UpdRdRow;
    row_rd.win        = row_entry_i;
    row_rd.job        = job_i;
    row_rd.status     = StatusOk;
    row_rd.upd        = 1'b1;
    row_rd.row_first  = !piece_q;
    row_rd.row_last   = piece_q || !page_cross;
    row_rd.chunk_last = row_rd.row_last;
    if (!piece_q) begin
      row_rd.addr   = {row_addr_i[AddrW-1:BeatBits], {BeatBits{1'b0}}};
      row_rd.offset = row_addr_i[BeatBits-1:0];
      row_rd.len    = page_cross ? {2'b00, ~first_beat} : {2'b00, end_beat - first_beat};
    end else begin
      row_rd.addr = {row_addr_i[AddrW-1:PageBits] + 1'b1, {PageBits{1'b0}}};
      row_rd.len  = {2'b00, end_beat};
    end
  end

  // State words are four bytes inside one beat
  always_comb begin
    state_rd            = '0;
    state_rd.kind       = RdRow;
    state_rd.slot       = UpdRdState;
    state_rd.win        = state_entry_i;
    state_rd.job        = job_i;
    state_rd.status     = StatusOk;
    state_rd.upd        = 1'b1;
    state_rd.row_first  = 1'b1;
    state_rd.row_last   = 1'b1;
    state_rd.chunk_last = 1'b1;
    state_rd.addr       = {state_addr_i[AddrW-1:BeatBits], {BeatBits{1'b0}}};
    state_rd.offset     = state_addr_i[BeatBits-1:0];
  end

  assign ctx_o.entry = row_entry_i;
  assign ctx_o.addr  = row_addr_i;
  assign ctx_o.bf16  = bf16_i;
  assign ctx_o.dim   = dim_i;
  assign ctx_o.slot  = row_slot_i;
  assign ctx_o.scale = row_scale_i;
  assign ctx_o.rate  = row_rate_i;

  // Merge gradient, row and state reads. After a halt only gradient reads and the second piece
  // of a split row still issue, because the gradient unit and the row path wait for them.
  logic       rd_valid_q;
  logic       rd_load;
  logic [2:0] request;
  logic [2:0] grant;

  assign request[SrcGrad]  = grad_valid_i;
  assign request[SrcRow]   = row_valid_i && (piece_q || (!halt_i && ctx_ready_i));
  assign request[SrcState] = state_valid_i && !halt_i;
  assign rd_load           = (!rd_valid_q || rd_ready_i) && (request != '0);

  cur_rr_arb #(
      .N(3)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (request),
      .advance_i(rd_load),
      .grant_o  (grant),
      /* verilator lint_off PINCONNECTEMPTY */
      .index_o  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign grad_ready_o = rd_load && grant[SrcGrad];
  assign ctx_valid_o = rd_load && grant[SrcRow] && !piece_q;
  assign row_pop_o    = (rd_load && grant[SrcRow] && (piece_q || !page_cross)) ||
      (row_valid_i && halt_i && !piece_q && row_drop_i);
  assign state_fire_o = rd_load && grant[SrcState];
  assign state_pop_o = state_fire_o || (state_valid_i && halt_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      piece_q    <= 1'b0;
    end else begin
      if (rd_load) begin
        rd_valid_q <= 1'b1;
      end else if (rd_ready_i) begin
        rd_valid_q <= 1'b0;
      end
      if (rd_load && grant[SrcRow]) begin
        piece_q <= !piece_q && page_cross;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_load) begin
      rd_o <= grant[SrcGrad] ? grad_i : (grant[SrcRow] ? row_rd : state_rd);
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign piece_o    = piece_q;

`ifndef SYNTHESIS
  a_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_o
  ));

  a_read_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o && (rd_o.slot != UpdRdGrad)
      |-> (rd_o.addr[BeatBits-1:0] == '0) &&
          ({1'b0, rd_o.addr[PageBits-1:BeatBits]} + rd_o.len[BeatBits:0]) < 7'd64);

  // Nothing new issues after a halt
  a_halt_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      halt_i && rd_load |-> grant[SrcGrad] || (grant[SrcRow] && piece_q));
`endif

endmodule
