// =============================================================================
// eu_ram_1rw.sv : single-port RAM wrapper
// =============================================================================

`include "eu_assert.svh"

module eu_ram_1rw #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned Bits = Width * Depth;
  localparam int unsigned FlopLimit = 4096;

`ifdef EU_ASAP7_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif

  // Macro tiling
  localparam int unsigned MacroDepth = 256;
  // Every 256-deep macro costs the same area per bit, so the widest that divides the word is used.
  localparam int unsigned MacroWidth = (Width % 128 == 0) ? 128 : (Width % 64 == 0) ? 64 : 32;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PadWidth = Columns * MacroWidth;
  localparam int unsigned Rows = Depth / MacroDepth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================

  if (Width < 1 || Depth < 2) begin : gen_bad_shape
    $fatal(1, "eu_ram_1rw: unsupported shape %0d x %0d", Depth, Width);
  end

  if (MacroBuild && Bits > FlopLimit && Depth % MacroDepth != 0) begin : gen_bad_macro_depth
    $fatal(1, "eu_ram_1rw: depth %0d is not a multiple of the macro depth %0d", Depth, MacroDepth);
  end

  if (MacroBuild && Bits > FlopLimit) begin : gen_macro

    // =========================================================================
    // ASAP7 fakeram tiles
    // =========================================================================

    logic [PadWidth-1:0] wdata_pad;
    logic [PadWidth-1:0] row_rdata  [Rows];
    logic [RowWidth-1:0] row_index;
    logic [RowWidth-1:0] read_row_q;
    logic [    Rows-1:0] row_enable;

    assign wdata_pad = PadWidth'(wdata_i);

    if (Rows > 1) begin : gen_row_index
      assign row_index = addr_i[AddrWidth-1:8];
    end else begin : gen_single_row
      assign row_index = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : gen_row
      assign row_enable[row] = req_i && (row_index == RowWidth'(row));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        if (MacroWidth == 128) begin : gen_w128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable[row]),
              .we_in  (we_i),
              .addr_in(addr_i[7:0]),
              .wd_in  (wdata_pad[column*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
          );
        end else if (MacroWidth == 64) begin : gen_w64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable[row]),
              .we_in  (we_i),
              .addr_in(addr_i[7:0]),
              .wd_in  (wdata_pad[column*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
          );
        end else begin : gen_w32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_enable[row]),
              .we_in  (we_i),
              .addr_in(addr_i[7:0]),
              .wd_in  (wdata_pad[column*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Output row select
    // The macros hold rd_out while ce_in is low and during a write, so the row
    // register is the only state needed to hold the last read word.
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_row_q <= row_index;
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
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `EU_ASSERT_CLK(addr_in_range, req_i |-> (32'(addr_i) < Depth), clk_i, 1'b1)

endmodule
