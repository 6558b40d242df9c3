// Register map as the register document gives it

typedef struct {
  string       name;
  logic [11:0] addr;
  logic [31:0] reset;
  logic [31:0] mask;
} config_word_t;

localparam int NumConfigWords = 57;

// Configuration words in CRC order, with their field masks
config_word_t config_words[NumConfigWords] = '{
    '{"PWM_PERIOD", 12'h100, 32'h0000_04B0, 32'h0000_07FF},
    '{"PWM_DITHER", 12'h104, 32'h0000_0000, 32'h0001_3F3F},
    '{"PWM_MODE", 12'h108, 32'h0000_3F00, 32'h0000_3F03},
    '{"PWM_DEAD", 12'h10C, 32'h0040_0060, 32'h00FF_00FF},
    '{"PWM_MINTIME", 12'h110, 32'h0140_0140, 32'h0FFF_0FFF},
    '{"PWM_DUTY_LIM", 12'h114, 32'hB333_0000, 32'hFFFF_FFFF},
    '{"PWM_UPDATE", 12'h118, 32'h0140_0030, 32'h0FFF_00FF},
    '{"PWM_TRIM_LIM", 12'h11C, 32'h0000_0800, 32'h0000_7FFF},
    '{"SMP_LEAD", 12'h140, 32'h0000_000C, 32'h0000_00FF},
    '{"SMP_BLANK", 12'h144, 32'h1028_1804, 32'hFFFF_FFFF},
    '{"SMP_GRID", 12'h148, 32'h015F_0032, 32'h017F_7F7F},
    '{"SMP_FILTER", 12'h14C, 32'h0803_0020, 32'h0F0F_0FFF},
    '{"SMP_STUCK", 12'h150, 32'h4100_1010, 32'hFFFF_FFFF},
    '{"SMP_STUCK_ON", 12'h154, 32'h100F_0140, 32'hFF0F_0FFF},
    '{"CMP_CTRL", 12'h180, 32'h05DC_0000, 32'h0FFF_0001},
    '{"CMP_VREF", 12'h184, 32'h000B_B800, 32'h000F_FFFF},
    '{"CMP_B0_B0", 12'h188, 32'h0000_0000, 32'h00FF_FFFF},
    '{"CMP_B0_B1", 12'h18C, 32'h0000_0000, 32'h00FF_FFFF},
    '{"CMP_B0_B2", 12'h190, 32'h0000_0000, 32'h00FF_FFFF},
    '{"CMP_B0_B3", 12'h194, 32'h0000_0000, 32'h00FF_FFFF},
    '{"CMP_B0_A1", 12'h198, 32'h0000_0000, 32'h00FF_FFFF},
    '{"CMP_B0_A2", 12'h19C, 32'h0000_0000, 32'h00FF_FFFF},
    '{"CMP_B0_A3", 12'h1A0, 32'h0000_0000, 32'h00FF_FFFF},
    '{"CMP_B1_B0", 12'h1A4, 32'h0000_0000, 32'h00FF_FFFF},
    '{"CMP_B1_B1", 12'h1A8, 32'h0000_0000, 32'h00FF_FFFF},
    '{"CMP_B1_B2", 12'h1AC, 32'h0000_0000, 32'h00FF_FFFF},
    '{"CMP_B1_B3", 12'h1B0, 32'h0000_0000, 32'h00FF_FFFF},
    '{"CMP_B1_A1", 12'h1B4, 32'h0000_0000, 32'h00FF_FFFF},
    '{"CMP_B1_A2", 12'h1B8, 32'h0000_0000, 32'h00FF_FFFF},
    '{"CMP_B1_A3", 12'h1BC, 32'h0000_0000, 32'h00FF_FFFF},
    '{"MTX_CTRL", 12'h1C0, 32'h0000_0080, 32'hFFFF_00F1},
    '{"OFS_CTRL", 12'h1D0, 32'h0402_0000, 32'hFF3F_3F03},
    '{"OFS_STEP", 12'h1D4, 32'h0040_03FF, 32'h03FF_03FF},
    '{"OFS_BOUND", 12'h1D8, 32'h0000_1000, 32'h00FF_FFFF},
    '{"TRN_CTRL", 12'h1E0, 32'h0960_0000, 32'h0FFF_0001},
    '{"TRN_ENTER", 12'h1E4, 32'h0000_1900, 32'h0003_FFFF},
    '{"TRN_EXIT", 12'h1E8, 32'h0000_0C80, 32'h0003_FFFF},
    '{"TRN_HANDBACK", 12'h1EC, 32'h0000_4000, 32'h0000_FFFF},
    '{"PH_CTRL", 12'h200, 32'h0000_1000, 32'h0000_FF03},
    '{"PH_ADD12", 12'h204, 32'h0000_0000, 32'h1FFF_1FFF},
    '{"PH_ADD34", 12'h208, 32'h0000_0000, 32'h1FFF_1FFF},
    '{"PH_ADD5", 12'h20C, 32'h0000_0000, 32'h1FFF_1FFF},
    '{"PH_PRIORITY", 12'h210, 32'h0000_14E5, 32'h0003_FFFF},
    '{"PH_DE", 12'h214, 32'h0000_0000, 32'h1FFF_1FFF},
    '{"FLT_OCP", 12'h240, 32'h0000_04C8, 32'h0000_0FFF},
    '{"FLT_OVP", 12'h244, 32'h0401_0D7A, 32'h0F0F_0FFF},
    '{"FLT_OV", 12'h248, 32'h4A8C_2CE4, 32'hFFFF_FFFF},
    '{"FLT_VIN", 12'h24C, 32'h0000_0000, 32'h0FFF_0FFF},
    '{"FLT_OT", 12'h250, 32'h0FFF_0FFF, 32'h0FFF_0FFF},
    '{"FLT_OT_HYST", 12'h254, 32'h00FF_0000, 32'h00FF_0FFF},
    '{"FLT_RESP0", 12'h258, 32'h1446_3723, 32'h3FFF_FFFF},
    '{"FLT_RESP1", 12'h25C, 32'h0000_0061, 32'h0000_01FF},
    '{"FLT_HICCUP", 12'h260, 32'h0003_0FA0, 32'h000F_FFFF},
    '{"SEQ_RAMP", 12'h280, 32'h03C0_03C0, 32'hFFFF_FFFF},
    '{"SEQ_PGOOD", 12'h284, 32'h0190_0096, 32'hFFFF_0FFF},
    '{"SEQ_MARGIN", 12'h288, 32'h0000_0000, 32'h0001_0FFF},
    '{"TLM_CTRL", 12'h2C0, 32'h0000_0004, 32'h0000_000F}
};

// Control and telemetry registers
localparam logic [11:0] AddrConfigFirst = 12'h100;
localparam logic [11:0] AddrConfigLast = 12'h2C0;
localparam logic [11:0] AddrTlmVout = 12'h300;
localparam logic [11:0] AddrTlmVoutMinmax = 12'h328;
localparam logic [11:0] AddrTlmItotMinmax = 12'h32C;
localparam logic [11:0] AddrTlmEnergyLo = 12'h330;
localparam logic [11:0] AddrTlmEnergyHi = 12'h334;
localparam logic [11:0] AddrCntReject = 12'h340;
localparam logic [11:0] AddrCntMissed = 12'h344;
localparam logic [11:0] AddrCntTransient = 12'h348;
localparam logic [11:0] AddrCntPhaseChange = 12'h34C;
localparam logic [11:0] AddrCntTaint = 12'h350;
localparam logic [11:0] AddrCntMissing = 12'h354;

localparam logic [31:0] CtrlEn = 32'h1;
localparam logic [31:0] CtrlCommit = 32'h2;
localparam logic [31:0] CtrlCrcEn = 32'h4;
localparam logic [31:0] CtrlFaultClr = 32'h8;
localparam logic [31:0] CtrlLogPop = 32'h10;
localparam logic [31:0] CtrlLogClr = 32'h20;

localparam int IrqWarn = 0;
localparam int IrqTrip = 1;
localparam int IrqCrcErr = 2;
localparam int IrqCommitDone = 3;
localparam int IrqMissedUpdate = 6;
localparam int IrqAdcFault = 11;

// Index of a configuration word by name
function automatic int config_index(string name);
  foreach (config_words[i]) if (config_words[i].name == name) return i;
  $fatal(1, "no configuration word %s", name);
  return -1;
endfunction

// Address of a configuration word by name
function automatic logic [11:0] config_addr(string name);
  return config_words[config_index(name)].addr;
endfunction

// Map an address to its access class
typedef enum int {
  AccessUnmapped,
  AccessReadOnly,
  AccessReadWrite,
  AccessConfig
} access_e;

function automatic access_e address_access(logic [11:0] addr);
  logic [11:0] word;
  word = {addr[11:2], 2'b00};
  foreach (config_words[i]) if (config_words[i].addr == word) return AccessConfig;
  case (word)
    AddrId, AddrStatus, AddrCrcValue, AddrLogStatus, AddrLogTime, AddrLogEntry:
    return AccessReadOnly;
    AddrCtrl, AddrIrqStatus, AddrIrqEnable, AddrCrcExpect, AddrStoreAddr, AddrStoreData:
    return AccessReadWrite;
    default: ;
  endcase
  if (word >= 12'h300 && word <= 12'h354 && word != 12'h338 && word != 12'h33C)
    return AccessReadOnly;
  return AccessUnmapped;
endfunction

// CRC-32 of zlib over the masked words, least significant byte first
function automatic logic [31:0] config_crc(logic [31:0] words[NumConfigWords]);
  logic [31:0] crc;
  crc = 32'hFFFF_FFFF;
  for (int i = 0; i < NumConfigWords; i++) begin
    logic [31:0] word;
    word = words[i] & config_words[i].mask;
    for (int b = 0; b < 4; b++) begin
      crc = crc ^ {24'h0, word[8*b+:8]};
      for (int bit_index = 0; bit_index < 8; bit_index++)
      crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
  end
  return crc ^ 32'hFFFF_FFFF;
endfunction

// Active configuration that a set of shadow words gives, field by field
function automatic qd_cfg_t words_to_cfg(logic [31:0] w[NumConfigWords]);
  qd_cfg_t cfg;
  cfg = '0;
  cfg.dpwm.period = w[0][10:0];
  cfg.dpwm.dither_amp = w[1][5:0];
  cfg.dpwm.dither_step = w[1][13:8];
  cfg.dpwm.dither_en = w[1][16];
  cfg.dpwm.mode = pwm_mode_e'(w[2][1:0]);
  cfg.dpwm.phase_en = w[2][13:8];
  cfg.dpwm.dead_rise = w[3][7:0];
  cfg.dpwm.dead_fall = w[3][23:16];
  cfg.dpwm.min_on = w[4][11:0];
  cfg.dpwm.min_off = w[4][27:16];
  cfg.dpwm.duty_min = w[5][15:0];
  cfg.dpwm.duty_max = w[5][31:16];
  cfg.dpwm.update_lead = w[6][7:0];
  cfg.dpwm.leb = w[6][27:16];
  cfg.dpwm.trim_limit = w[7][14:0];

  cfg.sample.iph_lead = w[8][7:0];
  cfg.sample.own_before = w[9][7:0];
  cfg.sample.own_after = w[9][15:8];
  cfg.sample.inv_after = w[9][23:16];
  cfg.sample.inv_late = w[9][31:24];
  cfg.sample.grid_pos = w[10][6:0];
  cfg.sample.grid_min = w[10][14:8];
  cfg.sample.grid_max = w[10][22:16];
  cfg.sample.grid_auto = w[10][24];
  cfg.sample.slew_limit = w[11][11:0];
  cfg.sample.escape_run = w[11][19:16];
  cfg.sample.taint_warn_run = w[11][27:24];
  cfg.sample.rail_run = w[12][7:0];
  cfg.sample.iph_stuck_run = w[12][15:8];
  cfg.sample.vout_stuck_span = w[12][27:16];
  cfg.sample.vout_stuck_run = w[12][31:28];
  cfg.sample.iph_stuck_on = w[13][11:0];
  cfg.sample.temp_every = w[13][19:16];
  cfg.sample.vout_margin = w[13][31:24];

  cfg.comp.bank_sel = w[14][0];
  cfg.comp.vin_jump = w[14][27:16];
  cfg.comp.vref = w[15][19:0];
  cfg.comp.bank0.b0 = w[16][23:0];
  cfg.comp.bank0.b1 = w[17][23:0];
  cfg.comp.bank0.b2 = w[18][23:0];
  cfg.comp.bank0.b3 = w[19][23:0];
  cfg.comp.bank0.a1 = w[20][23:0];
  cfg.comp.bank0.a2 = w[21][23:0];
  cfg.comp.bank0.a3 = w[22][23:0];
  cfg.comp.bank1.b0 = w[23][23:0];
  cfg.comp.bank1.b1 = w[24][23:0];
  cfg.comp.bank1.b2 = w[25][23:0];
  cfg.comp.bank1.b3 = w[26][23:0];
  cfg.comp.bank1.a1 = w[27][23:0];
  cfg.comp.bank1.a2 = w[28][23:0];
  cfg.comp.bank1.a3 = w[29][23:0];

  cfg.matrix.enable = w[30][0];
  cfg.matrix.gain_shift = w[30][7:4];
  cfg.matrix.gain = w[30][31:16];

  cfg.offset.enable = w[31][0];
  cfg.offset.writeback = w[31][1];
  cfg.offset.settle_periods = w[31][13:8];
  cfg.offset.measure_periods = w[31][21:16];
  cfg.offset.repeat_margin = w[31][31:24];
  cfg.offset.delta_init = w[32][9:0];
  cfg.offset.delta_floor = w[32][25:16];
  cfg.offset.bound = w[33][15:0];
  cfg.offset.window_guard = w[33][23:16];

  cfg.transient.enable = w[34][0];
  cfg.transient.max_on = w[34][27:16];
  cfg.transient.enter_thr = w[35][17:0];
  cfg.transient.exit_thr = w[36][17:0];
  cfg.transient.handback_duty = w[37][15:0];

  cfg.phase.enable = w[38][0];
  cfg.phase.de_enable = w[38][1];
  cfg.phase.dwell_periods = w[38][15:8];
  cfg.phase.add_thr_1 = w[39][12:0];
  cfg.phase.add_thr_2 = w[39][28:16];
  cfg.phase.add_thr_3 = w[40][12:0];
  cfg.phase.add_thr_4 = w[40][28:16];
  cfg.phase.add_thr_5 = w[41][12:0];
  cfg.phase.shed_hyst = w[41][28:16];
  cfg.phase.priority_order = w[42][17:0];
  cfg.phase.de_thr = w[43][12:0];
  cfg.phase.de_hyst = w[43][28:16];

  cfg.fault.ocp_code = w[44][7:0];
  cfg.fault.ocp_run = w[44][11:8];
  cfg.fault.ovp_code = w[45][11:0];
  cfg.fault.ovp_deglitch = w[45][19:16];
  cfg.fault.ovp_strobe_limit = w[45][27:24];
  cfg.fault.ov_thr = w[46][11:0];
  cfg.fault.ov_run = w[46][15:12];
  cfg.fault.uv_thr = w[46][27:16];
  cfg.fault.uv_run = w[46][31:28];
  cfg.fault.vin_uv_thr = w[47][11:0];
  cfg.fault.vin_uv_hyst = w[47][27:16];
  cfg.fault.ot_thr = w[48][11:0];
  cfg.fault.ot_warn_thr = w[48][27:16];
  cfg.fault.ot_hyst = w[49][11:0];
  cfg.fault.sat_factor = w[49][23:16];
  cfg.fault.response = {w[51][8:0], w[50][29:0]};
  cfg.fault.hiccup_time = w[52][15:0];
  cfg.fault.retry_limit = w[52][19:16];

  cfg.seq.ss_step = w[53][15:0];
  cfg.seq.stop_step = w[53][31:16];
  cfg.seq.pgood_window = w[54][11:0];
  cfg.seq.pgood_delay = w[54][31:16];
  cfg.seq.margin = w[55][11:0];
  cfg.seq.track_en = w[55][16];

  cfg.telem.filter_shift = w[56][3:0];
  return cfg;
endfunction

// Name the parts of two configurations that differ
function automatic string cfg_diff(qd_cfg_t seen, qd_cfg_t expected);
  string text;
  text = "";
  if (seen.dpwm !== expected.dpwm)
    text = {text, $sformatf(" dpwm %h/%h", seen.dpwm, expected.dpwm)};
  if (seen.sample !== expected.sample)
    text = {text, $sformatf(" sample %h/%h", seen.sample, expected.sample)};
  if (seen.comp !== expected.comp)
    text = {text, $sformatf(" comp %h/%h", seen.comp, expected.comp)};
  if (seen.matrix !== expected.matrix) text = {text, " matrix"};
  if (seen.offset !== expected.offset) text = {text, " offset"};
  if (seen.transient !== expected.transient) text = {text, " transient"};
  if (seen.phase !== expected.phase) text = {text, " phase"};
  if (seen.fault !== expected.fault)
    text = {text, $sformatf(" fault %h/%h", seen.fault, expected.fault)};
  if (seen.seq !== expected.seq) text = {text, " seq"};
  if (seen.telem !== expected.telem) text = {text, " telem"};
  return text;
endfunction
