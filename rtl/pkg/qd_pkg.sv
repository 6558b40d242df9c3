// Quilty-DPC shared types

package qd_pkg;

  // Each unit build uses only part of the shared constants.
  // verilator lint_off UNUSEDPARAM

  // Block sizes
  localparam int unsigned NumPhases = 6;
  localparam int unsigned PhaseIdxW = 3;
  localparam int unsigned FineW = 4;
  localparam int unsigned FineSteps = 16;
  localparam int unsigned PeriodW = 11;
  localparam int unsigned PeriodNominal = 1200;
  localparam int unsigned PeriodMin = 512;
  localparam int unsigned PeriodMax = 2047;
  localparam int unsigned DitherMax = 48;
  localparam int unsigned TimeW = 16;
  localparam int unsigned FineTimeW = TimeW + FineW;
  localparam int unsigned GridPoints = 12;
  localparam int unsigned TagW = 8;

  // Converter words
  localparam int unsigned VoutCodeW = 12;
  localparam int unsigned IphCodeW = 10;
  localparam int unsigned AuxCodeW = 12;
  localparam int unsigned CurrentSumW = 13;
  localparam int unsigned RefFracW = 8;
  localparam int unsigned RefW = VoutCodeW + RefFracW;
  localparam int unsigned ErrorW = 18;
  localparam int unsigned CoefW = 24;
  localparam int unsigned CoefFracW = 20;
  localparam int unsigned AccW = 40;
  localparam int unsigned DutyW = 16;
  localparam int unsigned TrimW = 16;
  localparam int unsigned OffsetW = 16;
  localparam int unsigned OnTimeW = PeriodW + FineW + 1;
  localparam int unsigned DeadW = 8;
  localparam int unsigned MinTimeW = 12;
  localparam int unsigned MatrixCoefW = 16;
  localparam int unsigned MatrixRowW = 16;
  localparam int unsigned TrimFracW = 8;
  localparam int unsigned MatrixIntegW = TrimW + TrimFracW;
  localparam int unsigned MatrixUpdateW = 31;

  // Balancing weighs the change of a row result 2^6 times the result itself
  localparam int unsigned MatrixPropShift = 6;

  // ADC macro limits
  localparam int unsigned VoutReqSpacing = 96;
  localparam int unsigned IphReqSpacing = 16;
  localparam int unsigned AuxReqSpacing = 48;
  localparam int unsigned AdcLatencyMax = 40;

  // Half width of the compensator's error dead band, half a Vout code in window error units
  localparam int unsigned CompDeadBand = 192;

  // Input feed-forward: Vin codes of 16 mV, u is the duty at VinNominal (48 V)
  localparam int unsigned VinNominal = 3000;
  localparam int unsigned VinFloor = 1016;
  localparam int unsigned VinTop = 3750;
  localparam int unsigned VinTaps = 3;
  localparam int unsigned VinEscapeRun = 3;
  localparam int unsigned VinJumpReset = 1500;
  localparam int unsigned VinRatioStepW = 4;
  localparam int unsigned VinRatioEntries = ((VinTop - VinFloor) >> VinRatioStepW) + 2;
  localparam int unsigned VinRatioW = 18;
  localparam int unsigned VinRatioFracW = 16;
  localparam int unsigned VinGainW = 17;
  localparam int unsigned VinInverse = 1431656;
  localparam int unsigned VinInverseW = 21;

  // Compensator run steps. A rewrite run starts at StepRewriteB0 and a shift run at
  // StepShiftA1, and a product issued in one step is added three steps later.
  typedef enum logic [4:0] {
    StepRewriteB0 = 5'd0,
    StepRewriteB1 = 5'd1,
    StepRewriteB2 = 5'd2,
    StepRewriteB3 = 5'd3,
    StepRewriteAddB1 = 5'd4,
    StepRewriteAddB2 = 5'd5,
    StepShiftA1 = 5'd6,
    StepShiftA2 = 5'd7,
    StepRound = 5'd8,
    StepSumB1 = 5'd9,
    StepSumB2 = 5'd10,
    StepSumB3 = 5'd11,
    StepSumA1 = 5'd12,
    StepSumA2 = 5'd13,
    StepSumA3 = 5'd14,
    StepAddA1 = 5'd15,
    StepAddA2 = 5'd16,
    StepAddA3 = 5'd17,
    StepSettle = 5'd18,
    StepLast = 5'd19
  } comp_step_e;

  // Limit hold of the compensator state, kept by a sample within CompHoldMargin of a limit of u
  localparam int unsigned CompHoldMargin = 256;

  typedef enum logic [1:0] {
    CompHoldNone = 2'd0,
    CompHoldHigh = 2'd1,
    CompHoldLow  = 2'd2
  } comp_hold_e;

  // Main path latency in clocks, the duty word leaving qd_comp three clocks after u
  localparam int unsigned SampleLatency = 6;
  localparam int unsigned ControlLatency = 7;
  localparam int unsigned CompLatency = ControlLatency + 3;
  localparam int unsigned DutyPathLatency = 2;
  localparam int unsigned MainPathLatency = SampleLatency + CompLatency + DutyPathLatency;

  // Bank stores
  localparam int unsigned NumBanks = 64;
  localparam int unsigned MatrixWords = 1152;
  localparam int unsigned MatrixWordsPerBank = 18;
  localparam int unsigned OffsetWords = 384;
  localparam int unsigned StoreAddrW = 11;

  // Fault log
  localparam int unsigned LogDepth = 16;

  typedef logic [NumPhases-1:0] phase_mask_t;
  typedef logic [TimeW-1:0] qd_time_t;
  typedef logic [FineTimeW-1:0] qd_fine_time_t;
  typedef logic [PeriodW-1:0] period_t;
  typedef logic [FineW-1:0] fine_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [VoutCodeW-1:0] vout_code_t;
  typedef logic [IphCodeW-1:0] iph_code_t;
  typedef logic [AuxCodeW-1:0] aux_code_t;
  typedef logic [RefW-1:0] ref_t;
  typedef logic signed [ErrorW-1:0] error_t;
  typedef logic signed [CoefW-1:0] coef_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic [DutyW-1:0] duty_t;
  typedef logic signed [TrimW-1:0] trim_t;
  typedef logic [OffsetW-1:0] offset_t;
  typedef logic [OnTimeW-1:0] on_time_t;
  typedef logic [DeadW-1:0] dead_t;
  typedef logic [MinTimeW-1:0] min_time_t;
  typedef logic signed [MatrixCoefW-1:0] matrix_coef_t;
  typedef logic signed [MatrixRowW-1:0] matrix_row_t;
  typedef logic signed [MatrixIntegW-1:0] matrix_integ_t;
  typedef logic signed [MatrixUpdateW-1:0] matrix_update_t;
  typedef logic [15:0] slope_t;
  typedef logic [VinRatioW-1:0] vin_ratio_t;
  typedef logic [VinGainW-1:0] vin_gain_t;

  // Modulation
  typedef enum logic [1:0] {
    ModeTrailing = 2'd0,
    ModeLeading  = 2'd1,
    ModeDual     = 2'd2
  } pwm_mode_e;

  // Auxiliary channel
  typedef enum logic {
    AuxVin  = 1'b0,
    AuxTemp = 1'b1
  } aux_chan_e;

  // Fault responses
  typedef enum logic [2:0] {
    RespIgnore   = 3'd0,
    RespWarn     = 3'd1,
    RespPhaseOff = 3'd2,
    RespHiccup   = 3'd3,
    RespLatch    = 3'd4
  } fault_resp_e;

  // Fault codes
  typedef enum logic [3:0] {
    FaultOcp      = 4'd0,
    FaultOvpFast  = 4'd1,
    FaultOv       = 4'd2,
    FaultUv       = 4'd3,
    FaultVinUv    = 4'd4,
    FaultOt       = 4'd5,
    FaultOtWarn   = 4'd6,
    FaultSat      = 4'd7,
    FaultAdcVout  = 4'd8,
    FaultAdcIph   = 4'd9,
    FaultAdcAux   = 4'd10,
    FaultCrc      = 4'd11,
    FaultTaintRun = 4'd12
  } fault_code_e;
  localparam int unsigned NumFaultCodes = 13;

  // Saturation factor that leaves the check unprogrammed
  localparam logic [7:0] SatFactorOff = 8'hFF;

  // Sequencer states
  typedef enum logic [2:0] {
    SeqOff        = 3'd0,
    SeqPrebias    = 3'd1,
    SeqSoftStart  = 3'd2,
    SeqRegulate   = 3'd3,
    SeqSoftStop   = 3'd4,
    SeqHiccupWait = 3'd5,
    SeqLatched    = 3'd6
  } seq_state_e;

  // Sequencer Vout window: 16 codes, sums of 16 and of the newest 12
  localparam int unsigned SeqWindowDepth = 16;
  localparam int unsigned SeqSumW = VoutCodeW + 4;
  typedef logic [SeqSumW-1:0] seq_sum_t;

  // DPWM channel arming
  typedef enum logic [1:0] {
    ArmArmed   = 2'd0,
    ArmKilled  = 2'd1,
    ArmRearmed = 2'd2
  } dpwm_arm_e;

  // DPWM scheduled gate edge
  typedef struct packed {
    qd_fine_time_t at;
    logic          level;
  } dpwm_edge_t;

  // ---------------------------------------------------------------------------
  // Configuration, one struct per unit, committed together
  // ---------------------------------------------------------------------------

  typedef struct packed {
    period_t          period;
    logic [5:0]       dither_amp;
    logic [5:0]       dither_step;
    logic             dither_en;
    pwm_mode_e        mode;
    phase_mask_t      phase_en;
    dead_t            dead_rise;
    dead_t            dead_fall;
    min_time_t        min_on;
    min_time_t        min_off;
    duty_t            duty_min;
    duty_t            duty_max;
    logic [7:0]       update_lead;
    min_time_t        leb;
    logic [TrimW-2:0] trim_limit;
  } cfg_dpwm_t;

  typedef struct packed {
    logic [7:0]           iph_lead;
    logic [7:0]           own_before;
    logic [7:0]           own_after;
    logic [7:0]           inv_after;
    logic [7:0]           inv_late;
    logic [6:0]           grid_pos;
    logic [6:0]           grid_min;
    logic [6:0]           grid_max;
    logic                 grid_auto;
    logic [VoutCodeW-1:0] slew_limit;
    logic [3:0]           escape_run;
    logic [3:0]           taint_warn_run;
    logic [7:0]           rail_run;
    logic [7:0]           iph_stuck_run;
    logic [11:0]          vout_stuck_span;
    logic [3:0]           vout_stuck_run;
    min_time_t            iph_stuck_on;
    logic [3:0]           temp_every;
    logic [7:0]           vout_margin;
  } cfg_sample_t;

  typedef struct packed {
    coef_t b0;
    coef_t b1;
    coef_t b2;
    coef_t b3;
    coef_t a1;
    coef_t a2;
    coef_t a3;
  } comp_bank_t;

  typedef struct packed {
    ref_t       vref;
    logic       bank_sel;
    aux_code_t  vin_jump;
    comp_bank_t bank0;
    comp_bank_t bank1;
  } cfg_comp_t;

  typedef struct packed {
    logic        enable;
    logic [3:0]  gain_shift;
    logic [15:0] gain;
  } cfg_matrix_t;

  typedef struct packed {
    logic       enable;
    logic       writeback;
    logic [5:0] settle_periods;
    logic [5:0] measure_periods;
    logic [7:0] repeat_margin;
    logic [9:0] delta_init;
    logic [9:0] delta_floor;
    offset_t    bound;
    logic [7:0] window_guard;
  } cfg_offset_t;

  typedef struct packed {
    logic      enable;
    error_t    enter_thr;
    error_t    exit_thr;
    min_time_t max_on;
    duty_t     handback_duty;
  } cfg_transient_t;

  typedef struct packed {
    logic                   enable;
    logic [CurrentSumW-1:0] add_thr_1;
    logic [CurrentSumW-1:0] add_thr_2;
    logic [CurrentSumW-1:0] add_thr_3;
    logic [CurrentSumW-1:0] add_thr_4;
    logic [CurrentSumW-1:0] add_thr_5;
    logic [CurrentSumW-1:0] shed_hyst;
    logic [7:0]             dwell_periods;
    logic [17:0]            priority_order;
    logic                   de_enable;
    logic [CurrentSumW-1:0] de_thr;
    logic [CurrentSumW-1:0] de_hyst;
  } cfg_phase_t;

  typedef struct packed {
    logic [7:0]                 ocp_code;
    logic [3:0]                 ocp_run;
    vout_code_t                 ovp_code;
    logic [3:0]                 ovp_deglitch;
    logic [3:0]                 ovp_strobe_limit;
    vout_code_t                 ov_thr;
    vout_code_t                 uv_thr;
    logic [3:0]                 ov_run;
    logic [3:0]                 uv_run;
    aux_code_t                  vin_uv_thr;
    aux_code_t                  vin_uv_hyst;
    aux_code_t                  ot_thr;
    aux_code_t                  ot_warn_thr;
    aux_code_t                  ot_hyst;
    logic [7:0]                 sat_factor;
    logic [3*NumFaultCodes-1:0] response;
    logic [15:0]                hiccup_time;
    logic [3:0]                 retry_limit;
  } cfg_fault_t;

  typedef struct packed {
    logic [15:0]        ss_step;
    logic [15:0]        stop_step;
    logic [11:0]        pgood_window;
    logic [15:0]        pgood_delay;
    logic signed [11:0] margin;
    logic               track_en;
  } cfg_seq_t;

  typedef struct packed {logic [3:0] filter_shift;} cfg_telem_t;

  typedef struct packed {
    cfg_dpwm_t           dpwm;
    cfg_sample_t sample;
    cfg_comp_t           comp;
    cfg_matrix_t         matrix;
    cfg_offset_t         offset;
    cfg_transient_t      transient;
    cfg_phase_t          phase;
    cfg_fault_t          fault;
    cfg_seq_t            seq;
    cfg_telem_t          telem;
  } qd_cfg_t;

  // ---------------------------------------------------------------------------
  // Interfaces between units
  // ---------------------------------------------------------------------------

  // Timebase and per-phase timing from qd_dpwm
  typedef struct packed {
    qd_time_t   now;
    logic       master_start;
    period_t    period;
    logic [3:0] master_index;
  } timebase_t;

  typedef struct packed {
    logic          run;
    logic          period_start;
    logic          update;
    logic          next_rise_valid;
    qd_fine_time_t next_rise;
    logic          next_fall_valid;
    qd_fine_time_t next_fall;
    on_time_t      on_time;
  } phase_timing_t;

  // Sample streams from qd_sample
  typedef struct packed {
    logic       valid;
    vout_code_t code;
    tag_t       tag;
    logic       substituted;
    logic       missing;
  } vout_sample_t;

  typedef struct packed {
    logic      valid;
    iph_code_t valley;
    iph_code_t peak;
    logic      valley_tainted;
    logic      peak_tainted;
  } phase_current_t;

  typedef struct packed {
    logic                   valid;
    logic [CurrentSumW-1:0] sum;
    phase_mask_t            mask;
    logic                   after_edge;
    logic                   tainted;
    qd_fine_time_t          at;
    qd_fine_time_t          edge_time;
  } cluster_sum_t;

  typedef struct packed {
    logic                      valid;
    logic                      after_edge;
    phase_mask_t               clean;
    iph_code_t [NumPhases-1:0] code;
  } cluster_codes_t;

  typedef struct packed {
    logic      valid;
    aux_chan_e chan;
    aux_code_t code;
    logic      tainted;
  } aux_sample_t;

  typedef struct packed {
    logic        vout_stuck;
    logic        vout_missing;
    phase_mask_t iph_stuck;
    phase_mask_t iph_missing;
    logic        aux_stuck;
    logic        aux_missing;
    logic        taint_run;
  } adc_fault_t;

  typedef struct packed {
    logic vout_reject;
    logic vout_taint;
    logic vout_missing;
    logic iph_reject;
    logic aux_reject;
  } sample_event_t;

  // Due tag for the update points
  typedef struct packed {
    logic valid;
    tag_t tag;
  } due_tag_t;

  // Common duty from qd_comp
  typedef struct packed {
    logic  valid;
    duty_t duty;
    tag_t  tag;
  } duty_word_t;

  typedef struct packed {
    logic   valid;
    duty_t  duty;
    error_t error;
  } preload_t;

  // Gate overrides into qd_dpwm
  typedef struct packed {
    phase_mask_t kill;
    phase_mask_t cbc_limit;
    phase_mask_t force_on;
    phase_mask_t force_off;
    phase_mask_t diode_emulation;
    phase_mask_t zero_cross;
    logic        rearm;
  } gate_ctrl_t;

  // Bank load request from qd_phase to qd_matrix and qd_offset
  typedef struct packed {
    logic        valid;
    phase_mask_t bank;
  } bank_load_t;

  // Fault manager controls
  typedef struct packed {
    phase_mask_t kill;
    phase_mask_t allowed;
    logic        hiccup;
    logic        restart;
    logic        latched;
    logic        fault;
  } fault_ctrl_t;

  // Sequencer controls
  typedef struct packed {
    seq_state_e state;
    logic       run;
    ref_t       vref;
    logic       rearm;
    logic       soft_start;
    logic       regulate;
    logic       pgood;
    logic       follow;
  } seq_ctrl_t;

  // Transient controls
  typedef struct packed {
    logic        active;
    phase_mask_t force_on;
    phase_mask_t force_off;
    logic        add_all;
    logic        hold_swap;
    logic        pin;
    duty_t       pin_duty;
  } transient_ctrl_t;

  // Transient states
  typedef enum logic [1:0] {
    TrnIdle     = 2'd0,
    TrnDrive    = 2'd1,
    TrnHold     = 2'd2,
    TrnHandback = 2'd3
  } transient_state_e;

  // Total of the active phase currents, in half codes of the current ADC
  localparam int unsigned PhaseTotalW = IphCodeW + 4;
  typedef logic signed [PhaseTotalW-1:0] phase_total_t;

  // Master boundaries after a diode-emulation exit before the next entry. 48 boundaries (120 us)
  // span about one period of the two-phase output resonance and of the light-load crossover, so
  // the currents of the first continuous periods have settled before the total is trusted again.
  localparam int unsigned PhaseDeRetry = 48;

  // Boundaries in a row with a light, positive total and an unchanged mask before an entry. The
  // entry duty follows the mean total of the newest block of PhaseDeBlock boundaries, and a
  // load still ramping down would leave that duty too high for a loop that hardly moves u in
  // discontinuous conduction.
  localparam int unsigned PhaseDeSteady = 32;
  localparam int unsigned PhaseDeBlock = 16;

  // Window error within which the output counts as settled for an entry (2 Vout codes). The
  // total then carries no charging current of the output capacitor.
  localparam int unsigned PhaseDeSettle = 2 * 384;

  // Window error above which diode emulation ends (20 Vout codes, 80 mV below the reference). In
  // discontinuous conduction the phase currents follow u and not the load, so a rising load
  // shows only as a sag of the output.
  localparam int unsigned PhaseDeSag = 20 * 384;

  // Window error beyond which u is stepped by a sixteenth in diode emulation (8 Vout codes), and
  // the values of u between two steps (768, 160 us). The linear loop moves u only a few LSB per
  // us at light load in discontinuous conduction, too slowly to remove an error of the entry duty.
  localparam int unsigned PhaseDeTrim = 8 * 384;
  localparam int unsigned PhaseDeTrimWait = 768;

  // Phase manager controls
  typedef struct packed {
    phase_mask_t active;
    phase_mask_t diode_emulation;
    logic        de_on;
  } phase_ctrl_t;

  // Fault events into the log
  typedef struct packed {
    logic                 valid;
    fault_code_e          code;
    logic [PhaseIdxW-1:0] phase;
    fault_resp_e          response;
  } fault_event_t;

  // Bank store load ports
  localparam int unsigned StoreWordW = 32;
  localparam int unsigned StoreLoadLatency = 2;
  localparam int unsigned StoreBurstMax = 18;

  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [StoreAddrW-1:0] addr;
    logic [StoreWordW-1:0] wdata;
  } store_req_t;

  typedef struct packed {
    logic                  valid;
    logic [StoreWordW-1:0] data;
  } store_rsp_t;

  // Offset optimizer
  localparam int unsigned PeriodIdW = 8;
  localparam int unsigned EstimateW = 16;
  localparam logic [EstimateW-1:0] EstimateMax = '1;
  localparam int unsigned EstimateLatency = 16;
  localparam int unsigned MeasureW = 22;
  localparam int unsigned CheckClocks = 80;
  localparam int unsigned OffsetWordsPerBank = NumPhases;

  typedef struct packed {
    logic                 valid;
    logic                 clean;
    logic [PeriodIdW-1:0] period;
    logic [EstimateW-1:0] estimate;
  } offset_result_t;

  typedef enum logic [2:0] {
    OfsOff     = 3'd0,
    OfsSweep   = 3'd1,
    OfsApply   = 3'd2,
    OfsMeasure = 3'd3,
    OfsCheck   = 3'd4
  } offset_state_e;

  // Telemetry values and min/max read strobes
  localparam int unsigned TelemFracW = 16;
  localparam int unsigned TelemIphW = IphCodeW + 1;
  localparam int unsigned TelemItotW = TelemIphW + 3;
  localparam int unsigned TelemCountW = 32;
  localparam int unsigned TelemEnergyW = 64;

  typedef struct packed {
    logic [VoutCodeW+TelemFracW-1:0]                vout;
    logic [AuxCodeW+TelemFracW-1:0]                 vin;
    logic [AuxCodeW+TelemFracW-1:0]                 temp;
    logic [TelemItotW+TelemFracW-1:0]               itotal;
    logic [NumPhases-1:0][TelemIphW+TelemFracW-1:0] iph;
    vout_code_t                                     vout_min;
    vout_code_t                                     vout_max;
    logic [TelemItotW-1:0]                          itot_min;
    logic [TelemItotW-1:0]                          itot_max;
    logic [TelemEnergyW-1:0]                        energy;
    logic [TelemCountW-1:0]                         cnt_reject;
    logic [TelemCountW-1:0]                         cnt_missed;
    logic [TelemCountW-1:0]                         cnt_transient;
    logic [TelemCountW-1:0]                         cnt_phase_change;
    logic [TelemCountW-1:0]                         cnt_taint;
    logic [TelemCountW-1:0]                         cnt_missing;
  } telem_t;

  typedef struct packed {
    logic vout_minmax;
    logic itot_minmax;
  } telem_clear_t;

  // Register addresses (byte offsets)
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrIrqStatus = 12'h00C;
  localparam logic [11:0] AddrIrqEnable = 12'h010;
  localparam logic [11:0] AddrCrcExpect = 12'h014;
  localparam logic [11:0] AddrCrcValue = 12'h018;
  localparam logic [11:0] AddrStoreAddr = 12'h01C;
  localparam logic [11:0] AddrStoreData = 12'h020;
  localparam logic [11:0] AddrLogStatus = 12'h024;
  localparam logic [11:0] AddrLogTime = 12'h028;
  localparam logic [11:0] AddrLogEntry = 12'h02C;

  localparam logic [31:0] IdValue = 32'h5144_0100;

  // Signed saturation
  localparam int unsigned SatW = 64;
  typedef logic signed [SatW-1:0] sat_value_t;

  // Limit a sign-extended value to the range of a signed word of the given width. The caller
  // passes a constant width, so only the equality of the top bits remains in the logic.
  function automatic sat_value_t sat_signed(sat_value_t value, int unsigned width);
    sat_value_t top;
    sat_value_t high_bits;
    top = ~((sat_value_t'(1) <<< (width - 1)) - sat_value_t'(1));
    high_bits = value & top;
    if ((high_bits == '0) || (high_bits == top)) begin
      return value;
    end else if (value[SatW-1]) begin
      return top;
    end else begin
      return ~top;
    end
  endfunction

  // Dead times below DeadTimeMin fine steps act as DeadTimeMin in every unit
  localparam dead_t DeadTimeMin = dead_t'(16);

  function automatic dead_t dead_time_effective(dead_t programmed);
    return (programmed < DeadTimeMin) ? DeadTimeMin : programmed;
  endfunction

  // Entry i of the Vin ratio table, round(VinNominal * 2^16 / v) at v = VinFloor + 16 i, halves up
  function automatic vin_ratio_t vin_ratio_entry(int unsigned index);
    longint unsigned code;
    longint unsigned scaled;
    code   = 64'(VinFloor) + (64'(index) << VinRatioStepW);
    scaled = 64'(VinNominal) << (VinRatioFracW + 1);
    return vin_ratio_t'((scaled + code) / (2 * code));
  endfunction

  // Preload reciprocal of the nominal Vin code, round(2^26 / VinNominal), halves up
  localparam int unsigned VinNominalRecip = ((1 << 27) / VinNominal + 1) / 2;

  // Reciprocal of a count, round(2^shift / count) with halves up, 0 for a count of 0
  function automatic logic [31:0] reciprocal(int unsigned count, int unsigned shift);
    if (count == 0) begin
      return '0;
    end
    return 32'(((64'd1 << (shift + 1)) / 64'(count) + 64'd1) / 64'd2);
  endfunction

  // Reciprocal of an active phase count, round(2^shift / count) with halves up, 0 outside 1 to 6
  function automatic logic [31:0] count_reciprocal(int unsigned count, int unsigned shift);
    if (count > NumPhases) begin
      return '0;
    end
    return reciprocal(count, shift);
  endfunction

  // count_reciprocal over every count of three bits
  typedef logic [7:0][31:0] count_recip_table_t;

  function automatic count_recip_table_t count_reciprocal_table(int unsigned shift);
    count_recip_table_t table_value;
    for (int count = 0; count < 8; count++) begin
      table_value[count] = count_reciprocal(count, shift);
    end
    return table_value;
  endfunction

  // Reciprocal of a window count of four bits, round(2^16 / count), 0 for a count of 0
  typedef logic [15:0][16:0] window_recip_table_t;

  function automatic window_recip_table_t window_reciprocal_table();
    window_recip_table_t table_value;
    for (int count = 0; count < 16; count++) begin
      table_value[count] = 17'(reciprocal(count, 16));
    end
    return table_value;
  endfunction

  // verilator lint_on UNUSEDPARAM

endpackage
