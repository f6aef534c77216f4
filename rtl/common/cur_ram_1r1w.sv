// One-read one-write RAM wrapper

module cur_ram_1r1w #(
    parameter int unsigned Words = 64,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     write_i,
    input  logic [$clog2(Words)-1:0] write_addr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     read_i,
    input  logic [$clog2(Words)-1:0] read_addr_i,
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
    // Behavioural model of a register-file macro: read data one cycle after the request.
    // A read of the address written in the same cycle returns the old data.
    logic [Width-1:0] mem_q[Words];

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        mem_q[write_addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        rdata_o <= mem_q[read_addr_i];
      end
    end
  end

`ifdef CUR_MACROS
  if (UseMacros) begin : g_macros
    // Up to 32 words take 32 x 46 macros, up to 64 words 64 x 64, deeper arrays 128 x 64
    localparam int unsigned AddrW = $clog2(Words);
    localparam int unsigned MacroWords = (Words <= 32) ? 32 : (Words <= 64) ? 64 : 128;
    localparam int unsigned MacroWidth = (Words <= 32) ? 46 : 64;
    localparam int unsigned MacroAddrW = $clog2(MacroWords);
    localparam int unsigned Rows = (Words + MacroWords - 1) / MacroWords;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? AddrW - MacroAddrW : 1;
    localparam int unsigned PaddedW = Columns * MacroWidth;

    logic [MacroAddrW-1:0]              macro_write_addr;
    logic [MacroAddrW-1:0]              macro_read_addr;
    logic [      RowW-1:0]              write_row;
    logic [      RowW-1:0]              read_row;
    logic [   PaddedW-1:0]              wdata_padded;
    logic [      Rows-1:0][PaddedW-1:0] rdata_rows;

    // Split the addresses into macro row and macro word
    if (Rows > 1) begin : g_rows
      assign write_row        = write_addr_i[AddrW-1:MacroAddrW];
      assign read_row         = read_addr_i[AddrW-1:MacroAddrW];
      assign macro_write_addr = write_addr_i[MacroAddrW-1:0];
      assign macro_read_addr  = read_addr_i[MacroAddrW-1:0];
    end else begin : g_one_row
      assign write_row        = '0;
      assign read_row         = '0;
      assign macro_write_addr = MacroAddrW'(write_addr_i);
      assign macro_read_addr  = MacroAddrW'(read_addr_i);
    end

    assign wdata_padded = PaddedW'(wdata_i);

    // Tile the macros in depth and width
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic write_enable;
      logic read_enable;

      assign write_enable = write_i && (write_row == RowW'(r));
      assign read_enable  = read_i && (read_row == RowW'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        if (MacroWords == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (macro_write_addr),
              .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (macro_read_addr),
              .rdata_out(rdata_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (MacroWords == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (macro_write_addr),
              .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (macro_read_addr),
              .rdata_out(rdata_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (macro_write_addr),
              .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (macro_read_addr),
              .rdata_out(rdata_rows[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Select the row of the last read, since each macro holds its read data until its next read
    if (Rows > 1) begin : g_read_select
      logic [RowW-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (read_i) begin
          read_row_q <= read_row;
        end
      end

      assign rdata_o = rdata_rows[read_row_q][Width-1:0];
    end else begin : g_read_one
      assign rdata_o = rdata_rows[0][Width-1:0];
    end
  end
`endif

endmodule
