// =============================================================================
// eu_pkg.sv : shared widths, descriptor and unit interface types
// =============================================================================

package eu_pkg;

  // ===========================================================================
  // Bus widths
  // ===========================================================================

  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW   = 4;
  localparam int unsigned AxiLenW  = 8;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned BeatElems = 4;
  localparam int unsigned MaxBurst  = 16;
  localparam int unsigned PageBytes = 4096;

  // AXI constants driven on every request
  localparam logic [2:0] AxiSize  = 3'd4;
  localparam logic [1:0] AxiIncr  = 2'b01;
  localparam logic [3:0] AxiCache = 4'b0011;
  localparam logic [2:0] AxiProt  = 3'b000;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // ===========================================================================
  // Layout sizes
  // ===========================================================================

  // EU_REDUCED lowers the FFT size and the CFAR window for the layout runs of
  // eu_fft and eu_cfe, which are too large to route here. EU_REFMAX32 halves
  // the CFAR window for the layout run of eu_cfe_list alone, whose full size
  // needs more memory than the layout machine has. Only make pnr sets them.
`ifdef EU_REDUCED
  localparam int unsigned SizeFftLog2 = 6;
  localparam int unsigned SizeRefMax  = 8;
`elsif EU_REFMAX32
  localparam int unsigned SizeFftLog2 = 9;
  localparam int unsigned SizeRefMax  = 32;
`else
  localparam int unsigned SizeFftLog2 = 9;
  localparam int unsigned SizeRefMax  = 64;
`endif

  // ===========================================================================
  // Frame geometry
  // ===========================================================================

  localparam int unsigned MaxRange   = 1024;
  localparam int unsigned MaxChirps  = 1 << SizeFftLog2;
  localparam int unsigned MaxChan    = 256;
  localparam int unsigned RangeW     = 10;  // range bin index
  localparam int unsigned RangeCntW  = 11;  // range count, 1 to 1024
  localparam int unsigned DopplerW   = 9;   // Doppler bin index
  localparam int unsigned HalfBinW   = 8;   // k within a half line
  localparam int unsigned ChanW      = 8;   // channel index
  localparam int unsigned ChanCntW   = 9;   // channel count, 1 to 256
  localparam int unsigned FftLog2W   = 4;
  localparam int unsigned FftLog2Min = 5;
  localparam int unsigned FftLog2Max = SizeFftLog2;
  localparam int unsigned FftStages  = SizeFftLog2;
  localparam int unsigned TileBins   = 16;
  localparam int unsigned TileBinW   = 4;
  localparam int unsigned RecLimitW  = 20;
  localparam int unsigned StrideW    = 32;
  localparam int unsigned NciShiftW  = 5;

  // ===========================================================================
  // Angle estimation geometry
  // ===========================================================================

  localparam int unsigned AngALog2Min = 3;
  localparam int unsigned AngALog2Max = 7;
  localparam int unsigned AngALog2W   = 3;
  localparam int unsigned AngRowsMax  = 16;
  localparam int unsigned AngRowsW    = 5;   // ROWS, 1 to 16
  localparam int unsigned AngELog2Max = 5;
  localparam int unsigned AngELog2W   = 3;
  localparam int unsigned AngGridMax  = 512; // ROWS x A
  localparam int unsigned AngColW     = 7;   // azimuth column or bin
  localparam int unsigned AngRowW     = 4;   // elevation row
  localparam int unsigned AngElBinW   = 5;   // elevation bin
  localparam int unsigned AngAzStages = AngALog2Max;
  localparam int unsigned AngElStages = AngELog2Max;
  localparam int unsigned AngFracW    = 12;  // TDM phase fraction F
  localparam int unsigned AngPowW     = 36;  // azimuth power P
  localparam int unsigned AngQW       = 32;  // elevation power Q
  localparam int unsigned LqW         = 16;
  localparam int unsigned AngLqCount  = 6;

  localparam logic [LqW-1:0] LqOfZero = 16'hFFFF;

  // ===========================================================================
  // Clutter map
  // ===========================================================================

  localparam int unsigned CmWordW    = 64;  // map word, mu in Q31.32 in bits 62:0
  localparam int unsigned CmMuW      = 63;
  localparam int unsigned CmFracW    = 32;
  localparam int unsigned CmWlog2W   = 4;   // W, 1 to 8
  localparam int unsigned CmWlog2Min = 1;
  localparam int unsigned CmWlog2Max = 8;

  // ===========================================================================
  // Doppler ambiguity resolution
  // ===========================================================================

  localparam int unsigned DarFoldsW   = 3;   // DAR_FOLDS, 1 to 4
  localparam int unsigned DarFoldsMin = 1;
  localparam int unsigned DarFoldsMax = 4;
  localparam int unsigned DarHypMax   = 16;  // H = 2^DAR_FOLDS
  localparam int unsigned DarFoldW    = 4;   // n, -8 to 7
  localparam int unsigned DarRatioW   = 20;  // rho, six integer and 14 fraction bits
  localparam int unsigned DarRatioQ   = 14;
  localparam int unsigned DarLog2W    = 4;   // DAR_LOG2D, 5 to 9
  localparam int unsigned DarLog2Min  = 5;   // job A's FFT size, whatever this build's
  localparam int unsigned DarLog2Max  = 9;
  localparam int unsigned DarUnfoldW  = 14;  // u = k_s + n*D_B, signed
  localparam int unsigned DarCells    = 3;   // bins a-1, a and a+1

  // ===========================================================================
  // Arithmetic widths
  // ===========================================================================

  localparam int unsigned IqW       = 16;
  localparam int unsigned TwiddleW  = 16;
  localparam int unsigned TwiddleQ  = 14;  // 1.0 is 16384
  localparam int unsigned WindowW   = 16;
  localparam int unsigned WindowQ   = 15;  // 1.0 is 32768
  localparam int unsigned PowerW    = 31;
  localparam int unsigned GroupW    = 34;
  localparam int unsigned ZW        = 38;
  localparam int unsigned MantW     = 16;
  localparam int unsigned ExpW      = 5;
  localparam int unsigned ScaleBias = 26;
  localparam int unsigned MarginW   = 16;  // signed, 8 fraction bits
  localparam int unsigned SatCntW   = 32;

  // ===========================================================================
  // CFAR parameter ranges
  // ===========================================================================

  localparam int unsigned RefW    = 7;  // P, 2 to 64
  localparam int unsigned GuardW  = 4;  // G, 0 to 8
  localparam int unsigned RankW   = 8;  // k, 1 to 128
  localparam int unsigned EdgeRkW = 7;  // edge rank, 1 to 64
  localparam int unsigned RefMax  = SizeRefMax;
  localparam int unsigned GuardMax = 8;
  localparam int unsigned ListMax = 2 * RefMax;

  // ===========================================================================
  // Enumerations
  // ===========================================================================

  typedef enum logic [1:0] {
    PASS_NONE    = 2'd0,
    PASS_DOPPLER = 2'd1,
    PASS_RANGE   = 2'd2,
    PASS_BOTH    = 2'd3
  } pass_e;

  typedef enum logic [2:0] {
    MODE_CA  = 3'd0,
    MODE_GO  = 3'd1,
    MODE_SO  = 3'd2,
    MODE_OS  = 3'd3,
    MODE_CM  = 3'd4,
    MODE_SUM = 3'd5
  } cfar_mode_e;

  typedef enum logic [1:0] {
    COMBINE_AND     = 2'd0,
    COMBINE_OR      = 2'd1,
    COMBINE_DOPPLER = 2'd2,
    COMBINE_RANGE   = 2'd3
  } combine_e;

  typedef enum logic {
    EDGE_MIRRORED = 1'b0,
    EDGE_ONE_SIDE = 1'b1
  } edge_e;

  // reference sides used for one cell under test
  typedef enum logic [1:0] {
    SIDE_BOTH = 2'd0,
    SIDE_LEAD = 2'd1,
    SIDE_LAG  = 2'd2
  } side_e;

  typedef enum logic [7:0] {
    CODE_NONE    = 8'h00,
    CODE_OK      = 8'h01,
    CODE_CONFIG  = 8'h02,
    CODE_AXI     = 8'h03,
    CODE_ABORTED = 8'h04
  } code_e;

  // validation rule numbers reported in the completion status
  typedef enum logic [7:0] {
    RULE_NONE      = 8'd0,
    RULE_PASS      = 8'd1,
    RULE_FFT_SIZE  = 8'd2,
    RULE_CHANNELS  = 8'd3,
    RULE_RANGE     = 8'd4,
    RULE_REPORT    = 8'd5,
    RULE_ALIGN     = 8'd6,
    RULE_D_PARAM   = 8'd7,
    RULE_D_WINDOW  = 8'd8,
    RULE_D_RANK    = 8'd9,
    RULE_R_PARAM   = 8'd10,
    RULE_R_WINDOW  = 8'd11,
    RULE_R_RANK    = 8'd12,
    RULE_EDGE_RANK = 8'd13,
    RULE_ANG_SIZE  = 8'd14,
    RULE_ANG_PASS  = 8'd15,
    RULE_ANG_GRID  = 8'd16,
    RULE_ANG_ALIGN = 8'd17,
    RULE_CM_SIZE   = 8'd18,
    RULE_CM_PASS   = 8'd19,
    RULE_CM_PARAM  = 8'd20,
    RULE_CM_ALIGN  = 8'd21,
    RULE_CM_STRIDE = 8'd22,
    RULE_DAR_SIZE  = 8'd23,
    RULE_DAR_PASS  = 8'd24,
    RULE_DAR_FOLDS = 8'd25,
    RULE_DAR_RATIO = 8'd26,
    RULE_DAR_LOG2D = 8'd27,
    RULE_DAR_ALIGN = 8'd28
  } rule_e;

  typedef enum logic [1:0] {
    CM_COMB_AND   = 2'd0,
    CM_COMB_OR    = 2'd1,
    CM_COMB_ALONE = 2'd2
  } cm_comb_e;

  // ===========================================================================
  // Descriptor, as stored in memory
  // ===========================================================================

  localparam int unsigned DescBytes     = 128;
  localparam int unsigned DescCfgBeats  = 6;
  localparam int unsigned DescCfgWords  = 24;
  localparam int unsigned DescStatusOff = 'h60;
  localparam int unsigned StatusBeats   = 2;

  // 256-byte descriptors add words from 0x80, fetched with the first 0x80
  // bytes as one run of eleven beats
  localparam int unsigned DescBytesLarge = 256;
  localparam int unsigned DescLargeBeats = 11;
  localparam int unsigned DescLargeWords = 48;

  // With DAR_EN in a 256-byte ring the words from 0xB0 follow as a second
  // burst of one beat, so descriptors without it keep their fetch cycles
  localparam int unsigned DescDarBeat    = 11;
  localparam int unsigned DescSizeW      = 9;

  // descriptor word offsets (in 32-bit words)
  localparam int unsigned DwCtrl      = 0;
  localparam int unsigned DwGeom      = 1;
  localparam int unsigned DwRange     = 2;
  localparam int unsigned DwReport    = 3;
  localparam int unsigned DwRecLimit  = 4;
  localparam int unsigned DwDcfar     = 5;
  localparam int unsigned DwDscale    = 6;
  localparam int unsigned DwRcfar     = 7;
  localparam int unsigned DwRscale    = 8;
  localparam int unsigned DwRescale   = 9;
  localparam int unsigned DwBaseHi0   = 10;
  localparam int unsigned DwBaseHi1   = 11;
  localparam int unsigned DwCubeBase  = 12;
  localparam int unsigned DwCubeChirp = 13;
  localparam int unsigned DwCubeChan  = 14;
  localparam int unsigned DwDcBase    = 15;
  localparam int unsigned DwDcRange   = 16;
  localparam int unsigned DwDcChan    = 17;
  localparam int unsigned DwPmBase    = 18;
  localparam int unsigned DwPmRow     = 19;
  localparam int unsigned DwRecBase   = 20;
  localparam int unsigned DwSnapBase  = 21;
  localparam int unsigned DwSnapStr   = 22;
  localparam int unsigned DwWinBase   = 23;
  localparam int unsigned DwAng       = 32;
  localparam int unsigned DwTblBase   = 33;
  localparam int unsigned DwTblBaseHi = 34;
  localparam int unsigned DwCm        = 36;
  localparam int unsigned DwCmScale   = 37;
  localparam int unsigned DwCmInBase  = 38;
  localparam int unsigned DwCmOutBase = 39;
  localparam int unsigned DwCmBaseHi  = 40;
  localparam int unsigned DwCmStride  = 41;
  localparam int unsigned DwDar       = 44;
  localparam int unsigned DwDarRatio  = 45;
  localparam int unsigned DwDarPmBase = 46;
  localparam int unsigned DwDarStride = 47;

  // Words 24 to 31 (status) are not used, and words 32 to 47 are zero in a
  // ring of 128-byte descriptors. Words 44 to 47 are zero unless DAR_EN.
  typedef logic [DescLargeWords*32-1:0] desc_raw_t;

  localparam int unsigned CtrlAngEn  = 24;
  localparam int unsigned CtrlCmEn   = 25;
  localparam int unsigned CtrlCmInit = 26;
  localparam int unsigned CtrlDarEn  = 27;
  localparam int unsigned CtrlDcBfp  = 28;

  // ===========================================================================
  // Shadow configuration of one job
  // ===========================================================================

  typedef struct packed {
    logic [MantW-1:0] mant;
    logic [ExpW-1:0]  expo;
  } scale_t;

  typedef struct packed {
    logic [RefW-1:0]    ref_cells;  // P per side
    logic [GuardW-1:0]  guard;      // G per side
    logic [1:0]         group_log2; // n = 1, 2, 4 or 8
    cfar_mode_e         mode;
    logic [RankW-1:0]   rank;       // k, two-sided
    logic [EdgeRkW-1:0] edge_rank;  // k at a one-sided range edge
    scale_t             scale;      // two-sided
    scale_t             edge_scale; // one-sided range edge
  } cfar_cfg_t;

  typedef struct packed {
    pass_e                 pass;
    logic                  irq_en;
    logic                  snap_en;
    logic                  peak_en;
    edge_e                 edge_policy;
    combine_e              combine;
    logic [FftLog2W-1:0]   fft_log2;
    logic [NciShiftW-1:0]  nci_shift;
    logic [FftStages-1:0]  stage_scale;
    logic [ChanCntW-1:0]   channels;
    logic [RangeW-1:0]     range_start;
    logic [RangeCntW-1:0]  range_count;
    logic [RangeW-1:0]     rep_start;
    logic [RangeCntW-1:0]  rep_count;
    logic [RecLimitW-1:0]  rec_limit;
    cfar_cfg_t             dcfar;
    cfar_cfg_t             rcfar;
    logic [AxiAddrW-1:0]   cube_base;
    logic [StrideW-1:0]    cube_chirp_stride;
    logic [StrideW-1:0]    cube_chan_stride;
    logic [AxiAddrW-1:0]   dc_base;
    logic [StrideW-1:0]    dc_range_stride;
    logic [StrideW-1:0]    dc_chan_stride;
    logic [AxiAddrW-1:0]   pm_base;
    logic [StrideW-1:0]    pm_row_stride;
    logic [AxiAddrW-1:0]   rec_base;
    logic [AxiAddrW-1:0]   snap_base;
    logic [StrideW-1:0]    snap_stride;
    logic [AxiAddrW-1:0]   win_base;
    logic                  ang_en;
    logic [AngALog2W-1:0]  a_log2;
    logic [AngRowsW-1:0]   rows;
    logic [AngELog2W-1:0]  e_log2;
    logic [AngAzStages-1:0] az_scale;
    logic [AngElStages-1:0] el_scale;
    logic [AxiAddrW-1:0]   tbl_base;
    logic                  cm_en;
    logic                  cm_init;    // low without cm_en
    logic [CmWlog2W-1:0]   cm_wlog2;
    logic [1:0]            cm_comb;
    scale_t                cm_scale;
    logic [AxiAddrW-1:0]   cm_in_base;
    logic [AxiAddrW-1:0]   cm_out_base;
    logic [StrideW-1:0]    cm_row_stride;
    logic                  dar_en;
    logic [DarFoldsW-1:0]  dar_folds;
    logic [DarRatioW-1:0]  dar_ratio;
    logic [DarLog2W-1:0]   dar_log2d;
    logic [AxiAddrW-1:0]   dar_pm_base;
    logic [StrideW-1:0]    dar_row_stride;
    logic                  dc_bfp;
  } cfg_t;

  // ===========================================================================
  // Complex sample, as stored in memory (I in the low half)
  // ===========================================================================

  typedef struct packed {
    logic signed [IqW-1:0] q;
    logic signed [IqW-1:0] i;
  } cplx_t;

  // ===========================================================================
  // Read engine client interface
  // ===========================================================================

  localparam int unsigned RdClients  = 5;
  localparam int unsigned RdClientW  = 3;
  localparam int unsigned RdDesc     = 0;
  localparam int unsigned RdWindow   = 1;
  localparam int unsigned RdTile     = 2;
  localparam int unsigned RdRow      = 3;
  localparam int unsigned RdGather   = 4;
  localparam int unsigned RdOutstand = 32;
  localparam int unsigned RunElemW   = 12;  // 1 to 2048 elements
  localparam int unsigned RsvElemW   = 7;   // 1 to 64 elements

  // three-dimensional fetch of 4-byte elements
  typedef struct packed {
    logic [AxiAddrW-1:0] addr;       // first element, 4-byte aligned
    logic [RunElemW-1:0] run_elems;  // contiguous elements per run
    logic [9:0]          runs1;      // runs in the inner dimension, 1 to 512
    logic [StrideW-1:0]  stride1;    // bytes between inner runs
    logic [ChanCntW-1:0] runs2;      // repeats of the inner dimension, 1 to 256
    logic [StrideW-1:0]  stride2;    // bytes between repeats
    logic                gather;     // pack elements across runs
  } rd_cmd_t;

  // space reserved by a client before eu_rd issues one burst
  typedef struct packed {
    logic [RsvElemW-1:0] elems;
  } rd_rsv_t;

  // packed read data, elements from lane 0 upwards
  typedef struct packed {
    logic [AxiDataW-1:0]  data;
    logic [BeatElems-1:0] mask;
    logic                 last;  // final beat of the command
    logic                 err;   // an element of this beat came from an error response
  } rd_beat_t;

  // ===========================================================================
  // Write engine client interface
  // ===========================================================================

  localparam int unsigned WrClients  = 4;
  localparam int unsigned WrClientW  = 2;
  localparam int unsigned WrCpl      = 0;
  localparam int unsigned WrDc       = 1;
  localparam int unsigned WrPm       = 2;
  localparam int unsigned WrDet      = 3;
  localparam int unsigned WrOutstand = 32;
  localparam int unsigned WrBeatsW   = 7;  // 1 to 64 beats per command

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;   // 16-byte aligned
    logic [WrBeatsW-1:0] beats;
  } wr_cmd_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;  // final beat of the command
  } wr_beat_t;

  // ===========================================================================
  // Error report from the AXI engines
  // ===========================================================================

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    axi_resp_e           resp;
    logic [2:0]          client;
  } axi_err_t;

  // ===========================================================================
  // Doppler pass streams
  // ===========================================================================

  typedef struct packed {
    logic [RangeW-1:0]   range_bin;  // absolute
    logic [TileBinW-1:0] slot;       // bin within the tile row
    logic [ChanW-1:0]    chan;
    logic                first_chan;
    logic                last_chan;
    logic                last_bin;   // last valid bin of the tile
    logic                last_job;   // last line of the Doppler pass
  } line_tag_t;

  // corner turn to FFT: samples bitrev(t) and bitrev(t) + D/2
  typedef struct packed {
    cplx_t                s0;
    cplx_t                s1;
    logic [HalfBinW-1:0]  t;
    line_tag_t            tag;
    logic                 last;  // final pair of the line
  } fft_in_t;

  // FFT output: bins k and k + D/2
  typedef struct packed {
    cplx_t                x0;
    cplx_t                x1;
    logic [HalfBinW-1:0]  k;
    line_tag_t            tag;
    logic                 last;
  } fft_out_t;

  // ===========================================================================
  // Estimator, threshold and detection streams
  // ===========================================================================

  typedef struct packed {
    logic [PowerW-1:0] power;
    logic              dflag;     // Doppler decision carried in bit 31
    logic [RangeW-1:0] idx;       // Doppler bin or range index in the row
    side_e             side;      // sides used by the CUT at this position
    logic              seg_last;  // final cell of a segment
    logic              line_last; // final cell of the line
  } cfe_in_t;

  typedef struct packed {
    logic [PowerW-1:0] power;
    logic              dflag;
    logic [ZW-1:0]     z;
    side_e             side;
    logic [RangeW-1:0] idx;
    logic              line_last;
  } cfe_out_t;

  // eu_cm to eu_thr: the estimator output with the clutter-map decision
  typedef struct packed {
    cfe_out_t cut;
    logic     cmflag;
  } thr_in_t;

  typedef struct packed {
    logic                flag;
    logic [DopplerW-1:0] idx;
    logic                line_last;
  } dop_dec_t;

  typedef struct packed {
    logic               cand;       // 0 marks the end of a row only
    logic [RangeW-1:0]  idx;        // range index in the computed range
    logic [PowerW-1:0]  power;
    logic [ZW-1:0]      z;
    logic [MarginW-1:0] margin;
    logic               dflag;
    logic               rflag;
    logic               one_sided;
  } cand_t;

  typedef struct packed {
    logic                det;        // 0 marks the end of the pass only
    logic                last;
    logic [DopplerW-1:0] doppler;
    logic [RangeW-1:0]   range_bin;  // absolute
    logic [PowerW-1:0]   power;
    logic [ZW-1:0]       z;
    logic [MarginW-1:0]  margin;
    logic                dflag;
    logic                rflag;
    logic                one_sided;
  } det_t;

  // ===========================================================================
  // Angle estimation streams
  // ===========================================================================

  // gathered element of one record, channels in order
  typedef struct packed {
    cplx_t                       sample;
    logic [ChanW-1:0]            chan;
    logic [DopplerW-1:0]         doppler;  // k of the record
    logic signed [DarFoldW-1:0]  fold;     // chosen n with DAR_EN, else 0
    logic                        last;     // channel C-1
  } ang_smp_t;

  // angle result of one record; lq holds P[u*-1], P[u*], P[u*+1], Q[v*-1],
  // Q[v*], Q[v*+1] from index 0
  typedef struct packed {
    logic                            valid;   // ANG_VALID
    logic [AngColW-1:0]              az_bin;
    logic [AngElBinW-1:0]            el_bin;
    logic [AngLqCount-1:0][LqW-1:0]  lq;
  } ang_res_t;

  // ===========================================================================
  // Doppler ambiguity resolution streams
  // ===========================================================================

  // record cell handed from eu_det to eu_dar, in record order
  typedef struct packed {
    logic [DopplerW-1:0] doppler;
    logic [RangeW-1:0]   range_bin;  // absolute
  } dar_req_t;

  // read command of eu_dar, issued through eu_det's gather client
  typedef struct packed {
    rd_cmd_t cmd;
    logic    last;  // final command of the record
  } dar_cmd_t;

  // result of one record, merged into bits 15:10 of record word 0
  typedef struct packed {
    logic                       multi;  // DAR_MULTI
    logic                       hit;    // DAR_HIT
    logic signed [DarFoldW-1:0] fold;   // n, 0 without a hit
  } dar_res_t;

  // ===========================================================================
  // Accumulator banks lent for the range pass
  // ===========================================================================

  // eu_nci's accumulator banks 0 to LoanBanks-1 are lent. Each is a 256 x 32
  // single-port RAM whose read data follows the request by one cycle.
  localparam int unsigned LoanBanks  = 32;
  localparam int unsigned LoanRowW   = 8;
  localparam int unsigned LoanWordW  = 32;
  localparam int unsigned BankTable  = 0;   // g even, g odd, position even, position odd
  localparam int unsigned BankGrid   = 4;   // two grid pairs
  localparam int unsigned BankScr    = 8;   // three scratch pairs
  localparam int unsigned BankHold   = 14;  // snapshot holds, one per record
  localparam int unsigned AngBanks   = 14;  // banks 0 to 13 belong to eu_ang
  localparam int unsigned HoldBanks  = 4;   // banks 14 to 17 belong to eu_det
  localparam int unsigned BankCm     = 18;  // clutter-map prefetch queue
  localparam int unsigned CmBanks    = 8;   // banks 18 to 25 belong to eu_cm
  localparam int unsigned BankCmWr   = 26;  // clutter-map writer beats
  localparam int unsigned CmWrBanks  = 6;   // banks 26 to 31 belong to eu_cm's writer

  typedef struct packed {
    logic                 req;
    logic                 we;
    logic [LoanRowW-1:0]  addr;
    logic [LoanWordW-1:0] wdata;
  } bank_req_t;

  // ===========================================================================
  // Record flags (word 0 of a detection record)
  // ===========================================================================

  localparam int unsigned RecFlagDoppler = 28;
  localparam int unsigned RecFlagRange   = 29;
  localparam int unsigned RecFlagEdge    = 30;
  localparam int unsigned RecFlagSnap    = 31;
  localparam int unsigned RecBytes       = 16;
  localparam int unsigned RecBytesAng    = 32;
  localparam int unsigned RecAngValid    = 31;  // bit of record word 4
  localparam int unsigned RecDarFold     = 10;  // bits 13:10, n
  localparam int unsigned RecDarHit      = 14;
  localparam int unsigned RecDarMulti    = 15;

  // ===========================================================================
  // Register offsets
  // ===========================================================================

  localparam logic [ApbAddrW-1:0] RegId         = 12'h000;
  localparam logic [ApbAddrW-1:0] RegVersion    = 12'h004;
  localparam logic [ApbAddrW-1:0] RegCtrl       = 12'h008;
  localparam logic [ApbAddrW-1:0] RegStatus     = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegRingBaseLo = 12'h010;
  localparam logic [ApbAddrW-1:0] RegRingBaseHi = 12'h014;
  localparam logic [ApbAddrW-1:0] RegRingSize   = 12'h018;
  localparam logic [ApbAddrW-1:0] RegProdIdx    = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegConsIdx    = 12'h020;
  localparam logic [ApbAddrW-1:0] RegIrqStatus  = 12'h024;
  localparam logic [ApbAddrW-1:0] RegIrqEnable  = 12'h028;
  localparam logic [ApbAddrW-1:0] RegErrAddrLo  = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegErrAddrHi  = 12'h030;
  localparam logic [ApbAddrW-1:0] RegErrInfo    = 12'h034;
  localparam logic [ApbAddrW-1:0] RegJobCount   = 12'h038;
  localparam logic [ApbAddrW-1:0] RegDescSize   = 12'h03C;
  localparam logic [ApbAddrW-1:0] RegPerfSamp   = 12'h040;
  localparam logic [ApbAddrW-1:0] RegPerfSpan   = 12'h044;
  localparam logic [ApbAddrW-1:0] RegPerfStall  = 12'h048;
  localparam logic [ApbAddrW-1:0] RegPerfJob    = 12'h04C;

  localparam logic [31:0] IdValue      = 32'h4555_5250;
  localparam logic [31:0] VersionValue = 32'h0001_0004;

  localparam int unsigned RingIdxW  = 12;
  localparam int unsigned RingSizeW = 13;
  localparam int unsigned RingMax   = 4096;

  localparam int unsigned IrqDone     = 0;
  localparam int unsigned IrqJobErr   = 1;
  localparam int unsigned IrqFetchErr = 2;
  localparam int unsigned IrqCplErr   = 3;
  localparam int unsigned IrqProdErr  = 4;
  localparam int unsigned IrqBits     = 5;

  typedef enum logic [2:0] {
    ERR_SRC_FETCH      = 3'd0,
    ERR_SRC_DATA_READ  = 3'd1,
    ERR_SRC_DATA_WRITE = 3'd2,
    ERR_SRC_COMPLETION = 3'd3
  } err_src_e;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic cfar_cfg_t decode_cfar(input logic [31:0] params, input logic [31:0] scale,
                                            input logic [31:0] edge_word);
    cfar_cfg_t c;
    c.ref_cells        = params[6:0];
    c.guard            = params[11:8];
    c.group_log2       = params[13:12];
    c.mode             = cfar_mode_e'(params[18:16]);
    c.rank             = params[27:20];
    c.scale.mant       = scale[15:0];
    c.scale.expo       = scale[20:16];
    c.edge_scale.mant  = edge_word[15:0];
    c.edge_scale.expo  = edge_word[20:16];
    c.edge_rank        = edge_word[30:24];
    return c;
  endfunction

  function automatic logic [31:0] desc_word(input desc_raw_t raw, input int unsigned index);
    return raw[index*32+:32];
  endfunction

  function automatic cfg_t decode_desc(input desc_raw_t raw);
    cfg_t        c;
    logic [31:0] w_ctrl;
    logic [31:0] w_geom;
    logic [31:0] w_hi0;
    logic [31:0] w_hi1;
    w_ctrl              = desc_word(raw, DwCtrl);
    w_geom              = desc_word(raw, DwGeom);
    w_hi0               = desc_word(raw, DwBaseHi0);
    w_hi1               = desc_word(raw, DwBaseHi1);
    c.pass              = pass_e'(w_ctrl[1:0]);
    c.irq_en            = w_ctrl[2];
    c.snap_en           = w_ctrl[3];
    c.peak_en           = w_ctrl[4];
    c.edge_policy       = edge_e'(w_ctrl[5]);
    c.combine           = combine_e'(w_ctrl[7:6]);
    c.fft_log2          = w_ctrl[11:8];
    c.nci_shift         = w_ctrl[20:16];
    c.channels          = w_geom[8:0];
    c.stage_scale       = w_geom[16+:FftStages];
    c.range_start       = desc_word(raw, DwRange)[9:0];
    c.range_count       = desc_word(raw, DwRange)[26:16];
    c.rep_start         = desc_word(raw, DwReport)[9:0];
    c.rep_count         = desc_word(raw, DwReport)[26:16];
    c.rec_limit         = desc_word(raw, DwRecLimit)[19:0];
    c.dcfar             = decode_cfar(desc_word(raw, DwDcfar), desc_word(raw, DwDscale), 32'h0);
    c.rcfar             = decode_cfar(desc_word(raw, DwRcfar), desc_word(raw, DwRscale),
                                      desc_word(raw, DwRescale));
    c.cube_base         = {w_hi0[7:0], desc_word(raw, DwCubeBase)};
    c.cube_chirp_stride = desc_word(raw, DwCubeChirp);
    c.cube_chan_stride  = desc_word(raw, DwCubeChan);
    c.dc_base           = {w_hi0[15:8], desc_word(raw, DwDcBase)};
    c.dc_range_stride   = desc_word(raw, DwDcRange);
    c.dc_chan_stride    = desc_word(raw, DwDcChan);
    c.pm_base           = {w_hi0[23:16], desc_word(raw, DwPmBase)};
    c.pm_row_stride     = desc_word(raw, DwPmRow);
    c.rec_base          = {w_hi0[31:24], desc_word(raw, DwRecBase)};
    c.snap_base         = {w_hi1[7:0], desc_word(raw, DwSnapBase)};
    c.snap_stride       = desc_word(raw, DwSnapStr);
    c.win_base          = {w_hi1[15:8], desc_word(raw, DwWinBase)};
    c.ang_en            = w_ctrl[CtrlAngEn];
    c.a_log2            = desc_word(raw, DwAng)[2:0];
    c.rows              = desc_word(raw, DwAng)[8:4];
    c.e_log2            = desc_word(raw, DwAng)[14:12];
    c.az_scale          = desc_word(raw, DwAng)[22:16];
    c.el_scale          = desc_word(raw, DwAng)[28:24];
    c.tbl_base          = {desc_word(raw, DwTblBaseHi)[7:0], desc_word(raw, DwTblBase)};
    c.cm_en             = w_ctrl[CtrlCmEn];
    c.cm_init           = w_ctrl[CtrlCmEn] && w_ctrl[CtrlCmInit];
    c.cm_wlog2          = desc_word(raw, DwCm)[3:0];
    c.cm_comb           = desc_word(raw, DwCm)[9:8];
    c.cm_scale.mant     = desc_word(raw, DwCmScale)[15:0];
    c.cm_scale.expo     = desc_word(raw, DwCmScale)[20:16];
    c.cm_in_base        = {desc_word(raw, DwCmBaseHi)[7:0], desc_word(raw, DwCmInBase)};
    c.cm_out_base       = {desc_word(raw, DwCmBaseHi)[15:8], desc_word(raw, DwCmOutBase)};
    c.cm_row_stride     = desc_word(raw, DwCmStride);
    c.dar_en            = w_ctrl[CtrlDarEn];
    c.dar_folds         = desc_word(raw, DwDar)[2:0];
    c.dar_log2d         = desc_word(raw, DwDar)[11:8];
    c.dar_pm_base       = {desc_word(raw, DwDar)[23:16], desc_word(raw, DwDarPmBase)};
    c.dar_ratio         = desc_word(raw, DwDarRatio)[DarRatioW-1:0];
    c.dar_row_stride    = desc_word(raw, DwDarStride);
    c.dc_bfp            = w_ctrl[CtrlDcBfp];
    return c;
  endfunction

endpackage
