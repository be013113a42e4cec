// =============================================================================
// eu_ram_1r1w.sv : two-port RAM wrapper, one read and one write
// =============================================================================

`include "eu_assert.svh"

// A read of the address written in the same cycle returns the old word, so a
// user that reads right behind its own write must forward the data itself.

module eu_ram_1r1w #(
    parameter int unsigned Width     = 32,
    parameter int unsigned Depth     = 64,
    // arrays of more bits than this go on macros
    parameter int unsigned FlopLimit = 4096
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned Bits = Width * Depth;

`ifdef EU_ASAP7_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif

  // Macro tiling
  // The 128-deep register file costs far less per bit than two 64-deep ones.
  // A depth under 32 uses the first words of one 32-deep tile.
  localparam int unsigned MacroDepth = (Depth % 128 == 0) ? 128 : (Depth % 64 == 0) ? 64 : 32;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadWidth = Columns * MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadAddrWidth = (AddrWidth > MacroAddrWidth) ? AddrWidth : MacroAddrWidth;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================

  if (Width < 1 || Depth < 2) begin : gen_bad_shape
    $fatal(1, "eu_ram_1r1w: unsupported shape %0d x %0d", Depth, Width);
  end

  if (MacroBuild && Bits > FlopLimit && Depth > MacroDepth && Depth % MacroDepth != 0)
  begin : gen_bad_macro_depth
    $fatal(1, "eu_ram_1r1w: depth %0d is not a multiple of the macro depth 32", Depth);
  end

  if (MacroBuild && Bits > FlopLimit) begin : gen_macro

    // =========================================================================
    // ASAP7 fakeregfile tiles
    // =========================================================================

    logic [    PadWidth-1:0] wdata_pad;
    logic [PadAddrWidth-1:0] waddr_pad;
    logic [PadAddrWidth-1:0] raddr_pad;
    logic [    PadWidth-1:0] row_rdata  [Rows];
    logic [    RowWidth-1:0] write_row;
    logic [    RowWidth-1:0] read_row;
    logic [    RowWidth-1:0] read_row_q;

    assign wdata_pad = PadWidth'(wdata_i);
    assign waddr_pad = PadAddrWidth'(waddr_i);
    assign raddr_pad = PadAddrWidth'(raddr_i);

    if (Rows > 1) begin : gen_row_index
      assign write_row = waddr_pad[PadAddrWidth-1:MacroAddrWidth];
      assign read_row  = raddr_pad[PadAddrWidth-1:MacroAddrWidth];
    end else begin : gen_single_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic write_enable;
      logic read_enable;

      assign write_enable = we_i && (write_row == RowWidth'(row));
      assign read_enable  = re_i && (read_row == RowWidth'(row));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        if (MacroDepth == 128) begin : gen_d128
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (waddr_pad[MacroAddrWidth-1:0]),
              .wdata_in (wdata_pad[column*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (raddr_pad[MacroAddrWidth-1:0]),
              .rdata_out(row_rdata[row][column*MacroWidth+:MacroWidth])
          );
        end else if (MacroDepth == 64) begin : gen_d64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (waddr_pad[MacroAddrWidth-1:0]),
              .wdata_in (wdata_pad[column*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (raddr_pad[MacroAddrWidth-1:0]),
              .rdata_out(row_rdata[row][column*MacroWidth+:MacroWidth])
          );
        end else begin : gen_d32
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (waddr_pad[MacroAddrWidth-1:0]),
              .wdata_in (wdata_pad[column*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (raddr_pad[MacroAddrWidth-1:0]),
              .rdata_out(row_rdata[row][column*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Output row select
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_o = row_rdata[read_row_q][Width-1:0];

    if (PadWidth > Width) begin : gen_pad_unused
      logic [Rows-1:0] unused_pad;
      for (genvar row = 0; row < Rows; row++) begin : gen_row_pad
        assign unused_pad[row] = ^row_rdata[row][PadWidth-1:Width];
      end
    end

  end else begin : gen_array

    // =========================================================================
    // Behavioural array
    // =========================================================================

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT_CLK(waddr_in_range, we_i |-> (32'(waddr_i) < Depth), clk_i, 1'b1)
  `EU_ASSERT_CLK(raddr_in_range, re_i |-> (32'(raddr_i) < Depth), clk_i, 1'b1)

endmodule
