// One-port RAM wrapper

module cur_ram_1p #(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 256
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     write_i,
    input  logic [$clog2(Words)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  // Map arrays over 4,096 bits to macros when asked, and keep smaller ones in flops
`ifdef CUR_MACROS
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacros = (Words * Width) > MaxFlopBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_flops
    // Behavioural model of a one-port macro: read data one cycle after the request
    logic [Width-1:0] mem_q[Words];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (write_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end

`ifdef CUR_MACROS
  if (UseMacros) begin : g_macros
    // Shallow arrays take 64 x 256 macros, wide ones 256 x 256, the rest 256 x 32
    localparam int unsigned AddrW = $clog2(Words);
    localparam int unsigned MacroWords = (Words <= 64) ? 64 : 256;
    localparam int unsigned MacroWidth = (Words <= 64 || Width > 128) ? 256 : 32;
    localparam int unsigned MacroAddrW = $clog2(MacroWords);
    localparam int unsigned Rows = (Words + MacroWords - 1) / MacroWords;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? AddrW - MacroAddrW : 1;
    localparam int unsigned PaddedW = Columns * MacroWidth;

    logic [MacroAddrW-1:0]              macro_addr;
    logic [      RowW-1:0]              row;
    logic [   PaddedW-1:0]              wdata_padded;
    logic [      Rows-1:0][PaddedW-1:0] rdata_rows;

    // Split the address into macro row and macro word
    if (Rows > 1) begin : g_rows
      assign row        = addr_i[AddrW-1:MacroAddrW];
      assign macro_addr = addr_i[MacroAddrW-1:0];
    end else begin : g_one_row
      assign row        = '0;
      assign macro_addr = MacroAddrW'(addr_i);
    end

    assign wdata_padded = PaddedW'(wdata_i);

    // Tile the macros in depth and width
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic enable;

      assign enable = req_i && (row == RowW'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        if (MacroWords == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroWidth == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (write_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_rows[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Select the row of the last read, since each macro holds its read data until its next read
    if (Rows > 1) begin : g_read_select
      logic [RowW-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (req_i && !write_i) begin
          read_row_q <= row;
        end
      end

      assign rdata_o = rdata_rows[read_row_q][Width-1:0];
    end else begin : g_read_one
      assign rdata_o = rdata_rows[0][Width-1:0];
    end
  end
`endif

endmodule
