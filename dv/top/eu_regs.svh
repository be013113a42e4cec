// =============================================================================
// eu_regs.svh : register map for the testbench, as in eu_regs.h
// =============================================================================

`ifndef EU_REGS_SVH
`define EU_REGS_SVH

// =============================================================================
// Offsets
// =============================================================================

localparam logic [11:0] RegId          = 12'h000;
localparam logic [11:0] RegVersion     = 12'h004;
localparam logic [11:0] RegCtrl        = 12'h008;
localparam logic [11:0] RegStatus      = 12'h00C;
localparam logic [11:0] RegRingBaseLo  = 12'h010;
localparam logic [11:0] RegRingBaseHi  = 12'h014;
localparam logic [11:0] RegRingSize    = 12'h018;
localparam logic [11:0] RegProdIdx     = 12'h01C;
localparam logic [11:0] RegConsIdx     = 12'h020;
localparam logic [11:0] RegIrqStatus   = 12'h024;
localparam logic [11:0] RegIrqEnable   = 12'h028;
localparam logic [11:0] RegErrAddrLo   = 12'h02C;
localparam logic [11:0] RegErrAddrHi   = 12'h030;
localparam logic [11:0] RegErrInfo     = 12'h034;
localparam logic [11:0] RegJobCount    = 12'h038;
localparam logic [11:0] RegDescSize    = 12'h03C;
localparam logic [11:0] RegPerfSamples = 12'h040;
localparam logic [11:0] RegPerfSpan    = 12'h044;
localparam logic [11:0] RegPerfStall   = 12'h048;
localparam logic [11:0] RegPerfJob     = 12'h04C;

// =============================================================================
// Values and fields
// =============================================================================

localparam logic [31:0] IdValue        = 32'h4555_5250;
localparam logic [31:0] VersionValue   = 32'h0001_0004;
localparam logic [15:0] VersionMajor   = 16'h0001;

localparam logic [31:0] DescSizeSmall  = 32'd128;
localparam logic [31:0] DescSizeLarge  = 32'd256;

localparam logic [31:0] CtrlEnable     = 32'h0000_0001;
localparam logic [31:0] CtrlAbort      = 32'h0000_0002;

localparam logic [31:0] StatusBusy     = 32'h0000_0001;
localparam logic [31:0] StatusPending  = 32'h0000_0002;
localparam logic [31:0] StatusFlushing = 32'h0000_0004;

localparam logic [31:0] IrqDone        = 32'h0000_0001;
localparam logic [31:0] IrqJobErr      = 32'h0000_0002;
localparam logic [31:0] IrqFetchErr    = 32'h0000_0004;
localparam logic [31:0] IrqCplErr      = 32'h0000_0008;
localparam logic [31:0] IrqProdErr     = 32'h0000_0010;
localparam logic [31:0] IrqAll         = 32'h0000_001F;

localparam logic [31:0] ErrInfoValid   = 32'h0000_0100;

// =============================================================================
// Ambiguity resolution descriptor and record fields
// =============================================================================

localparam logic [31:0] DescCtrlDarEn  = 32'h0800_0000;
localparam logic [ 7:0] DescDar        = 8'hB0;
localparam logic [ 7:0] DescDarRatio   = 8'hB4;
localparam logic [ 7:0] DescDarPmBase  = 8'hB8;
localparam logic [ 7:0] DescDarStride  = 8'hBC;

localparam logic [31:0] DarFoldsMask   = 32'h0000_0007;
localparam logic [31:0] DarLog2dMask   = 32'h0000_0F00;
localparam logic [31:0] DarBaseHiMask  = 32'h00FF_0000;
localparam int unsigned DarLog2dShift  = 8;
localparam int unsigned DarBaseHiShift = 16;

localparam logic [31:0] RecDarFoldMask = 32'h0000_3C00;
localparam int unsigned RecDarFoldLsb  = 10;
localparam logic [31:0] RecDarHitBit   = 32'h0000_4000;
localparam logic [31:0] RecDarMultiBit = 32'h0000_8000;

`endif
