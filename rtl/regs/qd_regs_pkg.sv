// Register block constants

package qd_regs_pkg;

  import qd_pkg::*;

  // Data path and counts
  localparam int unsigned RegW = 32;
  localparam int unsigned RegAddrW = 12;
  localparam int unsigned StrbW = RegW / 8;
  localparam int unsigned CfgWords = 57;
  localparam int unsigned CfgIdxW = 6;
  localparam int unsigned IrqBits = 12;
  localparam int unsigned LogCountW = 5;
  localparam int unsigned LogPtrW = 4;
  localparam int unsigned LogOverflowW = 8;
  localparam int unsigned LogTimeW = 32;

  // Longest APB wait, a shadow write held for one master period at the longest period
  localparam int unsigned ApbHoldClocks = 2;
  localparam int unsigned ApbWaitMax = PeriodMax + ApbHoldClocks;

  // Store sizes
  localparam int unsigned OffsetAddrW = 9;

  // CRC-32 (zlib)
  localparam logic [RegW-1:0] CrcPoly = 32'hEDB8_8320;
  localparam logic [RegW-1:0] CrcInit = 32'hFFFF_FFFF;

  // Configuration words in CRC order
  typedef enum logic [CfgIdxW-1:0] {
    CfgPwmPeriod = 6'd0,
    CfgPwmDither = 6'd1,
    CfgPwmMode = 6'd2,
    CfgPwmDead = 6'd3,
    CfgPwmMintime = 6'd4,
    CfgPwmDutyLim = 6'd5,
    CfgPwmUpdate = 6'd6,
    CfgPwmTrimLim = 6'd7,
    CfgSmpLead = 6'd8,
    CfgSmpBlank = 6'd9,
    CfgSmpGrid = 6'd10,
    CfgSmpFilter = 6'd11,
    CfgSmpStuck = 6'd12,
    CfgSmpStuckOn = 6'd13,
    CfgCmpCtrl = 6'd14,
    CfgCmpVref = 6'd15,
    CfgCmpB0B0 = 6'd16,
    CfgCmpB0B1 = 6'd17,
    CfgCmpB0B2 = 6'd18,
    CfgCmpB0B3 = 6'd19,
    CfgCmpB0A1 = 6'd20,
    CfgCmpB0A2 = 6'd21,
    CfgCmpB0A3 = 6'd22,
    CfgCmpB1B0 = 6'd23,
    CfgCmpB1B1 = 6'd24,
    CfgCmpB1B2 = 6'd25,
    CfgCmpB1B3 = 6'd26,
    CfgCmpB1A1 = 6'd27,
    CfgCmpB1A2 = 6'd28,
    CfgCmpB1A3 = 6'd29,
    CfgMtxCtrl = 6'd30,
    CfgOfsCtrl = 6'd31,
    CfgOfsStep = 6'd32,
    CfgOfsBound = 6'd33,
    CfgTrnCtrl = 6'd34,
    CfgTrnEnter = 6'd35,
    CfgTrnExit = 6'd36,
    CfgTrnHandback = 6'd37,
    CfgPhCtrl = 6'd38,
    CfgPhAdd12 = 6'd39,
    CfgPhAdd34 = 6'd40,
    CfgPhAdd5 = 6'd41,
    CfgPhPriority = 6'd42,
    CfgPhDe = 6'd43,
    CfgFltOcp = 6'd44,
    CfgFltOvp = 6'd45,
    CfgFltOv = 6'd46,
    CfgFltVin = 6'd47,
    CfgFltOt = 6'd48,
    CfgFltOtHyst = 6'd49,
    CfgFltResp0 = 6'd50,
    CfgFltResp1 = 6'd51,
    CfgFltHiccup = 6'd52,
    CfgSeqRamp = 6'd53,
    CfgSeqPgood = 6'd54,
    CfgSeqMargin = 6'd55,
    CfgTlmCtrl = 6'd56
  } cfg_word_e;

  typedef struct packed {
    logic [RegAddrW-1:0] addr;
    logic [RegW-1:0]     mask;
    logic [RegW-1:0]     reset;
  } cfg_word_info_t;

  localparam cfg_word_info_t CfgInfo[CfgWords] = '{
      '{addr: 12'h100, mask: 32'h000007FF, reset: 32'h000004B0},
      '{addr: 12'h104, mask: 32'h00013F3F, reset: 32'h00000000},
      '{addr: 12'h108, mask: 32'h00003F03, reset: 32'h00003F00},
      '{addr: 12'h10C, mask: 32'h00FF00FF, reset: 32'h00400060},
      '{addr: 12'h110, mask: 32'h0FFF0FFF, reset: 32'h01400140},
      '{addr: 12'h114, mask: 32'hFFFFFFFF, reset: 32'hB3330000},
      '{addr: 12'h118, mask: 32'h0FFF00FF, reset: 32'h01400030},
      '{addr: 12'h11C, mask: 32'h00007FFF, reset: 32'h00000800},
      '{addr: 12'h140, mask: 32'h000000FF, reset: 32'h0000000C},
      '{addr: 12'h144, mask: 32'hFFFFFFFF, reset: 32'h10281804},
      '{addr: 12'h148, mask: 32'h017F7F7F, reset: 32'h015F0032},
      '{addr: 12'h14C, mask: 32'h0F0F0FFF, reset: 32'h08030020},
      '{addr: 12'h150, mask: 32'hFFFFFFFF, reset: 32'h41001010},
      '{addr: 12'h154, mask: 32'hFF0F0FFF, reset: 32'h100F0140},
      '{addr: 12'h180, mask: 32'h0FFF0001, reset: 32'h05DC0000},
      '{addr: 12'h184, mask: 32'h000FFFFF, reset: 32'h000BB800},
      '{addr: 12'h188, mask: 32'h00FFFFFF, reset: 32'h00000000},
      '{addr: 12'h18C, mask: 32'h00FFFFFF, reset: 32'h00000000},
      '{addr: 12'h190, mask: 32'h00FFFFFF, reset: 32'h00000000},
      '{addr: 12'h194, mask: 32'h00FFFFFF, reset: 32'h00000000},
      '{addr: 12'h198, mask: 32'h00FFFFFF, reset: 32'h00000000},
      '{addr: 12'h19C, mask: 32'h00FFFFFF, reset: 32'h00000000},
      '{addr: 12'h1A0, mask: 32'h00FFFFFF, reset: 32'h00000000},
      '{addr: 12'h1A4, mask: 32'h00FFFFFF, reset: 32'h00000000},
      '{addr: 12'h1A8, mask: 32'h00FFFFFF, reset: 32'h00000000},
      '{addr: 12'h1AC, mask: 32'h00FFFFFF, reset: 32'h00000000},
      '{addr: 12'h1B0, mask: 32'h00FFFFFF, reset: 32'h00000000},
      '{addr: 12'h1B4, mask: 32'h00FFFFFF, reset: 32'h00000000},
      '{addr: 12'h1B8, mask: 32'h00FFFFFF, reset: 32'h00000000},
      '{addr: 12'h1BC, mask: 32'h00FFFFFF, reset: 32'h00000000},
      '{addr: 12'h1C0, mask: 32'hFFFF00F1, reset: 32'h00000080},
      '{addr: 12'h1D0, mask: 32'hFF3F3F03, reset: 32'h04020000},
      '{addr: 12'h1D4, mask: 32'h03FF03FF, reset: 32'h004003FF},
      '{addr: 12'h1D8, mask: 32'h00FFFFFF, reset: 32'h00001000},
      '{addr: 12'h1E0, mask: 32'h0FFF0001, reset: 32'h09600000},
      '{addr: 12'h1E4, mask: 32'h0003FFFF, reset: 32'h00001900},
      '{addr: 12'h1E8, mask: 32'h0003FFFF, reset: 32'h00000C80},
      '{addr: 12'h1EC, mask: 32'h0000FFFF, reset: 32'h00004000},
      '{addr: 12'h200, mask: 32'h0000FF03, reset: 32'h00001000},
      '{addr: 12'h204, mask: 32'h1FFF1FFF, reset: 32'h00000000},
      '{addr: 12'h208, mask: 32'h1FFF1FFF, reset: 32'h00000000},
      '{addr: 12'h20C, mask: 32'h1FFF1FFF, reset: 32'h00000000},
      '{addr: 12'h210, mask: 32'h0003FFFF, reset: 32'h000014E5},
      '{addr: 12'h214, mask: 32'h1FFF1FFF, reset: 32'h00000000},
      '{addr: 12'h240, mask: 32'h00000FFF, reset: 32'h000004C8},
      '{addr: 12'h244, mask: 32'h0F0F0FFF, reset: 32'h04010D7A},
      '{addr: 12'h248, mask: 32'hFFFFFFFF, reset: 32'h4A8C2CE4},
      '{addr: 12'h24C, mask: 32'h0FFF0FFF, reset: 32'h00000000},
      '{addr: 12'h250, mask: 32'h0FFF0FFF, reset: 32'h0FFF0FFF},
      '{addr: 12'h254, mask: 32'h00FF0FFF, reset: 32'h00FF0000},
      '{addr: 12'h258, mask: 32'h3FFFFFFF, reset: 32'h14463723},
      '{addr: 12'h25C, mask: 32'h000001FF, reset: 32'h00000061},
      '{addr: 12'h260, mask: 32'h000FFFFF, reset: 32'h00030FA0},
      '{addr: 12'h280, mask: 32'hFFFFFFFF, reset: 32'h03C003C0},
      '{addr: 12'h284, mask: 32'hFFFF0FFF, reset: 32'h01900096},
      '{addr: 12'h288, mask: 32'h00010FFF, reset: 32'h00000000},
      '{addr: 12'h2C0, mask: 32'h0000000F, reset: 32'h00000004}
  };

  // Telemetry page
  localparam logic [RegAddrW-1:0] AddrTlmVout = 12'h300;
  localparam logic [RegAddrW-1:0] AddrTlmVin = 12'h304;
  localparam logic [RegAddrW-1:0] AddrTlmTemp = 12'h308;
  localparam logic [RegAddrW-1:0] AddrTlmItotal = 12'h30C;
  localparam logic [RegAddrW-1:0] AddrTlmIph0 = 12'h310;
  localparam logic [RegAddrW-1:0] AddrTlmIph1 = 12'h314;
  localparam logic [RegAddrW-1:0] AddrTlmIph2 = 12'h318;
  localparam logic [RegAddrW-1:0] AddrTlmIph3 = 12'h31C;
  localparam logic [RegAddrW-1:0] AddrTlmIph4 = 12'h320;
  localparam logic [RegAddrW-1:0] AddrTlmIph5 = 12'h324;
  localparam logic [RegAddrW-1:0] AddrTlmVoutMinMax = 12'h328;
  localparam logic [RegAddrW-1:0] AddrTlmItotMinMax = 12'h32C;
  localparam logic [RegAddrW-1:0] AddrTlmEnergyLo = 12'h330;
  localparam logic [RegAddrW-1:0] AddrTlmEnergyHi = 12'h334;
  localparam logic [RegAddrW-1:0] AddrCntReject = 12'h340;
  localparam logic [RegAddrW-1:0] AddrCntMissed = 12'h344;
  localparam logic [RegAddrW-1:0] AddrCntTransient = 12'h348;
  localparam logic [RegAddrW-1:0] AddrCntPhaseChange = 12'h34C;
  localparam logic [RegAddrW-1:0] AddrCntTaint = 12'h350;
  localparam logic [RegAddrW-1:0] AddrCntMissing = 12'h354;

  // CTRL fields
  localparam int unsigned CtrlEn = 0;
  localparam int unsigned CtrlCommit = 1;
  localparam int unsigned CtrlCrcEn = 2;
  localparam int unsigned CtrlFaultClr = 3;
  localparam int unsigned CtrlLogPop = 4;
  localparam int unsigned CtrlLogClr = 5;

  // STORE_ADDR fields
  localparam int unsigned StoreSelBit = 15;

  // Interrupt bits
  typedef enum logic [3:0] {
    IrqWarn         = 4'd0,
    IrqTrip         = 4'd1,
    IrqCrcErr       = 4'd2,
    IrqCommitDone   = 4'd3,
    IrqPgoodRise    = 4'd4,
    IrqPgoodFall    = 4'd5,
    IrqMissedUpdate = 4'd6,
    IrqTaintRun     = 4'd7,
    IrqLogOverflow  = 4'd8,
    IrqTransient    = 4'd9,
    IrqPhaseChange  = 4'd10,
    IrqAdcFault     = 4'd11
  } irq_bit_e;

  // Fault log entry
  typedef struct packed {
    logic [LogTimeW-1:0]  time_stamp;
    fault_code_e          code;
    logic [PhaseIdxW-1:0] phase;
    fault_resp_e          response;
  } log_entry_t;

  // Bank store operation from the APB side
  typedef struct packed {
    logic                  store_sel;
    logic [StoreAddrW-1:0] addr;
    logic                  write;
    logic [RegW-1:0]       wdata;
    logic [StrbW-1:0]      strb;
  } store_op_t;

  // Byte-lane mask from the write strobes
  function automatic logic [RegW-1:0] strobe_mask(input logic [StrbW-1:0] strb);
    logic [RegW-1:0] mask;
    for (int lane = 0; lane < StrbW; lane++) begin
      mask[lane*8+:8] = {8{strb[lane]}};
    end
    return mask;
  endfunction

  // Merge write data into a word under the strobes
  function automatic logic [RegW-1:0] apply_strobe(
      input logic [RegW-1:0] old_word, input logic [RegW-1:0] wdata, input logic [StrbW-1:0] strb);
    logic [RegW-1:0] lanes;
    lanes = strobe_mask(strb);
    return (old_word & ~lanes) | (wdata & lanes);
  endfunction

  // Absorb one word into the reflected CRC-32, least significant bit first
  function automatic logic [RegW-1:0] crc32_word(input logic [RegW-1:0] crc,
                                                 input logic [RegW-1:0] data);
    logic [RegW-1:0] state;
    state = crc ^ data;
    for (int bit_idx = 0; bit_idx < RegW; bit_idx++) begin
      state = state[0] ? ((state >> 1) ^ CrcPoly) : (state >> 1);
    end
    return state;
  endfunction

endpackage
