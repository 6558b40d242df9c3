// Load transients on a converter started through the sequencer

// Start as the cold-start case of the sequencer does, at a light load and the reset soft-start
// step. The plant's load is a current sink, so a heavy load at enable pulls the output below
// ground before the first pulse and trips the soft start.
localparam logic [31:0] XientRamp = 32'h0F00_03C0;
localparam logic [31:0] XientPgood = 32'h0028_0096;
localparam logic [31:0] XientTrnCtrl = 32'h0960_0001;
localparam int XientPgoodDelay = 40;
localparam real XientLoadStart = 5.0;
localparam real XientLoadLow = 10.0;
localparam real XientLoadHigh = 50.0;
localparam real XientStepSlew = 100.0;
localparam real XientRampSlew = 0.5;
localparam real XientDeviationLimit = 0.360;
localparam real XientSettleLimitUs = 30.0;
localparam longint XientWindowUs = 60;
localparam longint XientSettleUs = 150;

// Input range of the compensator and plant documents
localparam real XientVinLow = 36.0;
localparam real XientVinHigh = 60.0;

// Plant Vout over a step window and the last clock outside the 1% band
bit     xient_watch = 1'b0;
real    xient_vout_min;
real    xient_vout_max;
longint xient_band_last_out;

always @(posedge clk) begin
  if (xient_watch) begin
    if (vout_volts < xient_vout_min) xient_vout_min = vout_volts;
    if (vout_volts > xient_vout_max) xient_vout_max = vout_volts;
    if (vout_volts < VoutTarget * 0.99 || vout_volts > VoutTarget * 1.01)
      xient_band_last_out = cycle;
  end
end

// Entries and exits of the transient response at the port of qd_transient
logic         xient_active_q = 1'b0;
longint       xient_entries         [$];
longint       xient_exits           [$];

longint       xient_state_at        [$];
int           xient_state_seen      [$];
logic   [1:0] xient_state_q = '0;

always @(posedge clk) begin
  logic active;
  active = rst_n && u_dut.u_transient.ctrl_o.active === 1'b1;
  if (active && !xient_active_q) xient_entries.push_back(cycle);
  if (!active && xient_active_q) xient_exits.push_back(cycle);
  xient_active_q <= active;
  if (rst_n && u_dut.u_transient.state_q !== xient_state_q) begin
    xient_state_at.push_back(cycle);
    xient_state_seen.push_back(int'(u_dut.u_transient.state_q));
  end
  xient_state_q <= u_dut.u_transient.state_q;
end

// Trace the plant and the unit through a step window, with +TRN_TRACE
always @(posedge clk) begin
  if (trn_trace && xient_watch &&
      (u_dut.u_transient.state_q !== xient_state_q || cycle % 48 == 0)) begin
    real itotal;
    real ipeak;
    itotal = 0.0;
    ipeak  = -1.0e9;
    foreach (iph_amps[k]) begin
      itotal += iph_amps[k];
      if (iph_amps[k] > ipeak) ipeak = iph_amps[k];
    end
    $display(
        "    trace %0d: state %0d vout %.4f iload %.2f itotal %.2f ipeak %.2f on %b off %b cbc %b u %0d duty %0d",
        cycle, u_dut.u_transient.state_q, vout_volts, tb_plant_iload(), itotal, ipeak,
        u_dut.u_transient.ctrl_o.force_on, u_dut.u_transient.ctrl_o.force_off,
        u_dut.u_transient.cbc_i, u_dut.u_comp.duty_o.duty, u_dut.u_comp.scaled_duty_o.duty);
  end
end

// Trace the clean and the raw Vout stream through a step window, with +TRN_TRACE
always @(posedge clk) begin
  if (trn_trace && (xient_watch || band_watch) && u_dut.vout_clean.valid === 1'b1)
    $display(
        "    sample %0d: clean %0d substituted %b missing %b",
        cycle,
        u_dut.vout_clean.code,
        u_dut.vout_clean.substituted,
        u_dut.vout_clean.missing
    );
  if (trn_trace && (xient_watch || band_watch) && u_dut.vout_raw.valid === 1'b1)
    $display("    sample %0d: raw %0d", cycle, u_dut.vout_raw.code);
end

// Power good only in regulation
bit     xient_pgood_watch = 1'b0;
longint xient_pgood_early = 0;

always @(negedge clk) begin
  if (xient_pgood_watch && pgood === 1'b1 && regs_seq_state != SeqRegulate) xient_pgood_early++;
end

// Active mask and bank load requests of the phase manager
bit           xient_phase_watch = 1'b0;
logic   [5:0] xient_active_seen        [$];
longint       xient_active_at          [$];
logic   [5:0] xient_active_q2 = '0;
longint       xient_load_at = -1;
logic   [5:0] xient_load_bank;

// Read the mask at the port of qd_top, so the order of the observer's process does not matter
always @(posedge clk) begin
  if (xient_phase_watch) begin
    if (u_dut.active_mask !== xient_active_q2) begin
      xient_active_seen.push_back(u_dut.active_mask);
      xient_active_at.push_back(cycle);
    end
    if (u_dut.u_phase.load_o.valid === 1'b1) begin
      xient_load_at   = cycle;
      xient_load_bank = u_dut.u_phase.load_o.bank;
    end
  end
  xient_active_q2 <= u_dut.active_mask;
end

// Compensator ports against the rewrite rules of the compensator document. Every accepted
// sample shifts the 12-code error window, a preload of qd_transient is checked against the
// handback error of the transient document, and the first sample after a preload must give
// the output of the rewritten state.
typedef struct {
  longint at;
  int     duty;
  int     expected;
  int     preload_duty;
  bit     repeats;
} xient_word_t;

bit          xient_comp_check = 1'b1;
int          xient_window                    [$];
longint      xient_vref_before = 0;
longint      xient_vref_now = 0;
longint      xient_sample_vref = 0;
bit          xient_pending = 1'b0;
bit          xient_pending_bank;
longint      xient_pending_at;
int          xient_pending_duty;
int          xient_pending_error;
int          xient_previous_code = -1;
xient_word_t xient_expect                    [$];
xient_word_t xient_words                     [$];
longint      xient_preloads = 0;
longint      xient_preload_errors = 0;
longint      xient_word_errors = 0;
int          xient_idle_words                [$];
longint      xient_idle_loads                [$];
longint      xient_entry_loads               [$];
int          xient_entry_words               [$];
real         xient_idle_vin                  [$];
real         xient_entry_vin                 [$];
longint      xient_reference_checks = 0;
longint      xient_reference_errors = 0;
bit          xient_reference_pending = 1'b0;
int          xient_handback_register = 16384;
int          xient_steps_made = 0;
int          xient_entries_at_first = 0;
longint      xient_sample_at                 [$];
longint      xient_enable_at = 0;

// Signed value of a 24-bit coefficient
function automatic longint xient_coef(int bank, int index);
  logic [23:0] raw;
  raw = 24'(bank_codes[bank][index]);
  return longint'($signed(raw));
endfunction

function automatic longint xient_sat(longint value, int bits);
  longint top;
  top = (longint'(1) << (bits - 1)) - 1;
  if (value > top) return top;
  if (value < -top - 1) return -top - 1;
  return value;
endfunction

function automatic longint xient_band(longint x);
  if (x > 192) return x - 192;
  if (x < -192) return x + 192;
  return 0;
endfunction

// Window error of the compensator for a window sum at a reference
function automatic longint xient_window_error(longint vref, longint sum);
  return (12 * vref - 256 * sum) >>> 3;
endfunction

// First output after a rewrite with duty D and handback error, for a sample at filter error e
function automatic int xient_rewrite_output(int bank, int duty, int handback_error, longint e);
  longint rewrite_error;
  longint b_sum;
  longint a_sum;
  longint whole;
  longint rounded;
  longint history;
  longint acc;
  longint y;
  longint low;
  longint high;
  rewrite_error = xient_band(longint'(handback_error));
  b_sum = xient_coef(bank, 0) + xient_coef(bank, 1) + xient_coef(bank, 2) + xient_coef(bank, 3);
  a_sum = xient_coef(bank, 4) + xient_coef(bank, 5) + xient_coef(bank, 6);
  whole = b_sum * rewrite_error;
  rounded = (whole + (longint'(1) << 19)) >>> 20;
  history = xient_sat(longint'(duty) - rounded, 18);
  acc = xient_sat((b_sum - xient_coef(bank, 0)) * rewrite_error - a_sum * history, 40);
  acc = xient_sat(xient_coef(bank, 0) * e + acc, 40);
  y = (acc + (longint'(1) << 19)) >>> 20;
  low = longint'(regs_cfg.dpwm.duty_min);
  high = longint'(regs_cfg.dpwm.duty_max);
  if (y > high) return int'(high);
  if (y < low) return int'(low);
  return int'(y);
endfunction

// Load term of the transient document (Load term), formed from the current samples at the port
// of qd_top, so the handback duty check can allow for the change of the load between the
// averaged block and the preload
int     xient_valley_kept[6] = '{512, 512, 512, 512, 512, 512};
int     xient_peak_kept  [6] = '{512, 512, 512, 512, 512, 512};
longint xient_load_recent[$];

function automatic longint xient_load_term();
  longint sum;
  longint count;
  longint negative;
  longint recip;
  longint mean;
  longint resist;
  longint dead;
  longint slot;
  longint dead_duty;
  longint term;
  sum = 0;
  count = 0;
  negative = 0;
  for (int k = 0; k < 6; k++) begin
    if (u_dut.active_mask[k] !== 1'b1) continue;
    count++;
    sum += longint'(xient_peak_kept[k] + xient_valley_kept[k] - 1024);
    if (xient_valley_kept[k] < 512) negative++;
  end
  recip  = (count == 0) ? 0 : ((longint'(1) << 16) / count + 1) / 2;
  mean   = (sum * recip) >>> 15;
  resist = (((mean * 435) >>> 4) * 22370) >>> 22;
  dead   = longint'(regs_cfg.dpwm.dead_rise);
  if (dead < 16) dead = 16;
  slot = longint'(regs_cfg.dpwm.period) / 32;
  if (slot < 16) slot = 16;
  dead_duty = ((((dead * ((longint'(1) << 21) / (32 * slot + 16) + 1) / 2) * negative) >>> 8) *
               recip) >>> 15;
  term = resist - ((dead_duty * longint'(u_dut.vin_gain)) >>> 16);
  return xient_sat(term, 16);
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (xient_valley_kept[k]) begin
      xient_valley_kept[k] = 512;
      xient_peak_kept[k]   = 512;
    end
    xient_load_recent.delete();
  end else begin
    xient_load_recent.push_back(xient_load_term());
    while (xient_load_recent.size() > 12) void'(xient_load_recent.pop_front());
    for (int k = 0; k < 6; k++) begin
      if (u_dut.phase_current[k].valid === 1'b1 && u_dut.phase_current[k].valley_tainted === 1'b0)
        xient_valley_kept[k] = int'(u_dut.phase_current[k].valley);
      if (u_dut.phase_current[k].valid === 1'b1 && u_dut.phase_current[k].peak_tainted === 1'b0)
        xient_peak_kept[k] = int'(u_dut.phase_current[k].peak);
    end
  end
end

always @(posedge clk) begin
  if (!rst_n) begin
    xient_window.delete();
    xient_pending = 1'b0;
    xient_expect.delete();
    xient_previous_code = -1;
  end else begin
    // Shift the window and form the sample's error
    if (u_dut.u_comp.sample_i.valid === 1'b1) begin
      int     code;
      longint sum;
      longint e;
      code = int'(u_dut.u_comp.sample_i.code);
      if (xient_window.size() == 0) repeat (11) xient_window.push_front(code);
      xient_window.push_front(code);
      while (xient_window.size() > 12) void'(xient_window.pop_back());
      sum = 0;
      foreach (xient_window[i]) sum += longint'(xient_window[i]);
      e = xient_sat(xient_band(xient_window_error(xient_vref_before, sum)), 18);
      xient_sample_vref = longint'(u_dut.u_comp.vref_i);
      xient_sample_at.push_back(cycle);
      while (xient_sample_at.size() > 1024) void'(xient_sample_at.pop_front());
      if (xient_pending && cycle >= xient_pending_at + 21) begin
        xient_word_t word;
        word.at = cycle;
        word.duty = -1;
        word.preload_duty = xient_pending_duty;
        word.repeats = code == xient_previous_code;
        word.expected = xient_rewrite_output(int'(xient_pending_bank), xient_pending_duty,
                                             xient_pending_error, e);
        xient_expect.push_back(word);
        xient_pending = 1'b0;
      end
      xient_previous_code = code;
    end

    // Handback preloads against the window
    if (u_dut.u_comp.preload_i.valid === 1'b1 && (xient_active_q || u_dut.u_transient.ctrl_o.active
        === 1'b1)) begin
      longint sum;
      longint expected;
      int     duty;
      int     handback_error;
      duty = int'(u_dut.u_comp.preload_i.duty);
      handback_error = int'($signed(u_dut.u_comp.preload_i.error));
      if (xient_window.size() == 12) begin
        sum = 0;
        foreach (xient_window[i]) sum += longint'(xient_window[i]);
        expected = xient_sat(
          xient_window_error(
            xient_sample_vref, sum + longint'(xient_window[0]) - longint'(xient_window[11])
          ),
          18
        );
        xient_preloads++;
        if (xient_comp_check && longint'(handback_error) != expected) begin
          xient_preload_errors++;
          error(
              $sformatf(
              "clock %0d: handback error %0d, the window gives %0d", cycle, handback_error, expected
              ));
        end
      end

      // Duty reference from the idle words before the entry
      if (xient_reference_pending && xient_comp_check) begin
        xient_reference_pending = 1'b0;
        if (xient_entry_words.size() >= 64) begin
          int     low;
          int     high;
          real    ratio_low;
          real    ratio_high;
          longint load_low;
          longint load_high;
          longint term_low;
          longint term_high;
          low        = 1 << 30;
          high       = -1;
          ratio_low  = 1.0;
          ratio_high = 1.0;
          load_low   = longint'(1) << 30;
          load_high  = -(longint'(1) << 30);
          term_low   = longint'(1) << 30;
          term_high  = -(longint'(1) << 30);

          // Scale the range to the present source, as the handback duty follows Vout over Vin.
          // The load term is not scaled, so the dead-time duty (327 LSB) widens the range, and
          // the rounded voltage ratio adds up to 2 LSB.
          for (int i = xient_entry_words.size() - 96; i < xient_entry_words.size() - 16; i++) begin
            real ratio;
            if (i < 0) continue;
            if (xient_entry_words[i] < low) low = xient_entry_words[i];
            if (xient_entry_words[i] > high) high = xient_entry_words[i];
            if (xient_entry_loads[i] < load_low) load_low = xient_entry_loads[i];
            if (xient_entry_loads[i] > load_high) load_high = xient_entry_loads[i];
            ratio = xient_entry_vin[i] / vin_volts;
            if (ratio < ratio_low) ratio_low = ratio;
            if (ratio > ratio_high) ratio_high = ratio;
          end
          if (ratio_low < 1.0) low = int'($floor(low * ratio_low - 327.0 * (1.0 - ratio_low))) - 2;
          if (ratio_high > 1.0)
            high = int'($ceil(high * ratio_high + 327.0 * (ratio_high - 1.0))) + 2;

          // Move the range by the change of the load term from the averaged block to the
          // preload, H = U_ref - L_ref + L. The load term of the last clocks before the preload
          // covers the pipeline of the unit.
          foreach (xient_load_recent[j]) begin
            if (xient_load_recent[j] < term_low) term_low = xient_load_recent[j];
            if (xient_load_recent[j] > term_high) term_high = xient_load_recent[j];
          end
          low  = low + int'(term_low - load_high);
          high = high + int'(term_high - load_low);
          $display(
              "  clock %0d: handback duty %0d, idle words with the load term %0d to %0d (term %0d to %0d before, %0d to %0d at the preload)",
              cycle, duty, low, high, load_low, load_high, term_low, term_high);
          xient_reference_checks++;
          if (duty < low || duty > high) begin
            xient_reference_errors++;
            error($sformatf(
                  "clock %0d: handback duty %0d outside the idle duty words %0d to %0d before the entry",
                  cycle,
                  duty,
                  low,
                  high
                  ));
          end
        end
      end
      xient_pending = 1'b1;
      xient_pending_at = cycle;
      xient_pending_duty = duty;
      xient_pending_error = handback_error;
      xient_pending_bank = u_dut.u_comp.bank_o;
    end

    // Words of the preloaded samples
    if (u_dut.u_comp.duty_o.valid === 1'b1) begin
      int duty;
      duty = int'(u_dut.u_comp.duty_o.duty);
      if (xient_expect.size() > 0 && xient_expect[0].at + 7 == cycle) begin
        xient_word_t word;
        word = xient_expect.pop_front();
        word.duty = duty;
        xient_words.push_back(word);
        if (xient_comp_check && duty != word.expected) begin
          xient_word_errors++;
          error($sformatf(
                "clock %0d: first word after the preload of duty %0d is %0d, the rewrite gives %0d",
                cycle,
                word.preload_duty,
                duty,
                word.expected
                ));
        end
      end
      while (xient_expect.size() > 0 && xient_expect[0].at + 7 < cycle)
      void'(xient_expect.pop_front());
      if (!xient_active_q && regs_seq_state == SeqRegulate) begin
        xient_idle_words.push_back(duty);
        xient_idle_vin.push_back(vin_volts);
        xient_idle_loads.push_back(xient_load_recent.size() > 0 ? xient_load_recent[$] : 0);
        while (xient_idle_words.size() > 256) void'(xient_idle_words.pop_front());
        while (xient_idle_loads.size() > 256) void'(xient_idle_loads.pop_front());
        while (xient_idle_vin.size() > 256) void'(xient_idle_vin.pop_front());
      end
    end

    // Freeze the idle words at an entry
    if (u_dut.u_transient.ctrl_o.active === 1'b1 && !xient_active_q) begin
      xient_entry_words = xient_idle_words;
      xient_entry_loads = xient_idle_loads;
      xient_entry_vin = xient_idle_vin;
      xient_reference_pending = 1'b1;
    end
  end
  xient_vref_before = longint'(u_dut.u_comp.vref_i);
end

// Compensator bank changes at its port
longint xient_bank_at = -1;
logic   xient_bank_q = 1'b0;
longint xient_bank_in_transient = 0;

always @(posedge clk) begin
  if (rst_n && u_dut.u_comp.bank_o !== xient_bank_q) xient_bank_at = cycle;
  if (rst_n && u_dut.u_transient.ctrl_o.active === 1'b1 && u_dut.u_comp.bank_o === 1'b1)
    xient_bank_in_transient++;
  xient_bank_q <= u_dut.u_comp.bank_o;
end

task automatic test_xient();
  run_case("xient_start");
  run_case("xient_vin_low");
  run_case("xient_vin_high");
  run_case("xient_handback");
  run_case("xient_repeat");
  run_case("xient_soft_start");
  run_case("xient_fault");
  run_case("xient_shed");
  run_case("xient_commit");
  run_case("xient_two_phases");
endtask

`TB_CASE_PROCESS(xient_start)
`TB_CASE_PROCESS(xient_vin_low)
`TB_CASE_PROCESS(xient_vin_high)
`TB_CASE_PROCESS(xient_handback)
`TB_CASE_PROCESS(xient_repeat)
`TB_CASE_PROCESS(xient_soft_start)
`TB_CASE_PROCESS(xient_fault)
`TB_CASE_PROCESS(xient_shed)
`TB_CASE_PROCESS(xient_commit)
`TB_CASE_PROCESS(xient_two_phases)

// Configure and enable the converter from 0 V at a load, with the transient response on
task automatic xient_enable(real vin, real load);
  seq_start(vin, load, 0.0, XientRamp, XientPgood, 1'b0);
  write_config(config_index("TRN_CTRL"), XientTrnCtrl);

  // Valley samples ahead of the low-side turn-off window, as the offset document asks
  write_config(config_index("SMP_LEAD"), 32'd12);
  commit_and_wait("transient response on");
  xient_handback_register = int'(config_words[config_index("TRN_HANDBACK")].reset[15:0]);
  xient_comp_check = 1'b1;
  xient_preloads = 0;
  xient_preload_errors = 0;
  xient_word_errors = 0;
  xient_reference_checks = 0;
  xient_reference_errors = 0;
  xient_words.delete();
  xient_entries.delete();
  xient_exits.delete();
  xient_idle_words.delete();
  xient_idle_vin.delete();
  xient_pgood_early = 0;
  xient_pgood_watch = 1'b1;
  xient_bank_in_transient = 0;
  xient_steps_made = 0;
  xient_enable_at = cycle;
  apb.write(AddrCtrl, CtrlEn);
  ctrl_keep = CtrlEn;
  path_enable();
endtask

// Soft start to power good, then bring the load slowly to the start of the steps
task automatic xient_start_up(real vin, output bit ok);
  bit     reached;
  longint regulate_at;
  longint pgood_at;
  real    ramp_us;
  ok = 1'b0;
  $display("  enable at %.0f V and %.0f A from 0 V", vin, XientLoadStart);
  xient_enable(vin, XientLoadStart);
  wait_state(SeqRegulate, 2300 * ClocksPerUs, reached);
  if (!reached) return;
  regulate_at = cycle;
  $display("  soft start: %0d master periods from level %0d, regulate %.1f us after the enable",
           u_seq_expect.softstart_periods, u_seq_expect.start_level,
           real'(cycle - xient_enable_at) / 480.0);
  wait_pgood(1000, reached);
  if (!reached) return;
  pgood_at = cycle;
  $display("  power good %.1f us after regulate (DELAY %0d periods), Vout %.4f V",
           real'(pgood_at - regulate_at) / 480.0, XientPgoodDelay, vout_volts);
  check(pgood_at - regulate_at >= longint'(XientPgoodDelay) * 1152, $sformatf(
        "power good %0d clocks after regulate, DELAY is %0d periods",
        pgood_at - regulate_at,
        XientPgoodDelay
        ));
  check(vout_volts > 0.99 * VoutTarget && vout_volts < 1.01 * VoutTarget, $sformatf(
        "Vout %.4f V at power good", vout_volts));

  // Slow ramp to the low load and settle
  ramp_us = (XientLoadLow - XientLoadStart) / XientRampSlew;
  $display("  load %.0f A to %.0f A at %.1f A/us, then %0d us to settle", XientLoadStart,
           XientLoadLow, XientRampSlew, XientSettleUs);
  tb_plant_load(XientLoadLow, XientRampSlew);
  clocks(longint'(ramp_us) * ClocksPerUs + XientSettleUs * ClocksPerUs);
  $display("  settled: Vout %.4f V, load %.1f A, duty %0d, %0d fault events", vout_volts,
           tb_plant_iload(), comp_last_duty, fault_events.size());
  check(vout_volts > 0.99 * VoutTarget && vout_volts < 1.01 * VoutTarget, $sformatf(
        "Vout %.4f V after the ramp to %.0f A", vout_volts, XientLoadLow));
  check_eq(pgood, 1, "pgood_o before the steps");
  check_eq(fault_events.size(), 0, "fault events during the start");
  ok = pgood === 1'b1 && fault === 1'b0;
endtask

// Transient entries counted in telemetry
task automatic xient_count(output longint count);
  logic [31:0] data;
  apb.read(AddrCntTransient, data);
  count = longint'(data);
endtask

// One load step, its deviation from the target and the time to stay within 1%
task automatic xient_step(real load, string what, bit limits, output real deviation,
                          output real settle_us, output longint entries);
  longint stepped;
  longint count_before;
  longint count_after;
  if (xient_steps_made == 0) xient_entries_at_first = xient_entries.size();
  xient_steps_made++;
  xient_count(count_before);
  xient_vout_min = 1.0e9;
  xient_vout_max = -1.0e9;
  xient_band_last_out = cycle;
  xient_watch = 1'b1;
  tb_plant_load(load, XientStepSlew);
  stepped = cycle;
  clocks(XientWindowUs * ClocksPerUs);
  xient_watch = 1'b0;
  xient_count(count_after);
  entries = count_after - count_before;
  deviation = (xient_vout_max - VoutTarget > VoutTarget - xient_vout_min) ?
      xient_vout_max - VoutTarget : VoutTarget - xient_vout_min;
  settle_us = real'(xient_band_last_out - stepped) / real'(ClocksPerUs);
  $display(
      "  %s: Vout %.4f to %.4f V, deviation %.1f mV (limit 360), within 1%% after %.1f us (limit 30), %0d transient entries",
      what, xient_vout_min, xient_vout_max, 1000.0 * deviation, settle_us, entries);
  if (limits) begin
    check(deviation <= XientDeviationLimit, $sformatf(
          "%s: deviation %.1f mV above 360 mV", what, 1000.0 * deviation));
    check(settle_us <= XientSettleLimitUs, $sformatf(
          "%s: %.1f us to stay within 1%%", what, settle_us));
  end
  check_eq(entries, 1, $sformatf("%s: transient entries counted in CNT_TRANSIENT", what));
endtask

// Compensator checks of the handbacks so far
function automatic void xient_comp_report();
  $display(
      "  compensator: %0d handback preloads (%0d errors), %0d preloaded words (%0d errors), %0d duty references (%0d errors)",
      xient_preloads, xient_preload_errors, xient_words.size(), xient_word_errors,
      xient_reference_checks, xient_reference_errors);
  check(xient_preloads > 0, "no handback preload seen");
  check(xient_words.size() > 0, "no word of a preloaded sample seen");
endfunction

// Fault-free end of a case, with the missed updates. After load steps, wait 100 us more and
// check that no handback was followed by a second entry.
task automatic xient_finish();
  if (xient_steps_made > 0) begin
    clocks(100 * ClocksPerUs);
    $display("  %0d transient entries at the port for %0d load steps",
             xient_entries.size() - xient_entries_at_first, xient_steps_made);
    check_eq(xient_entries.size() - xient_entries_at_first, xient_steps_made,
             "transient entries at the port since the first step, one per step");
  end
  foreach (fault_events[i])
    $display(
        "  event %0d: %s phase %0d %s in clock %0d",
        i,
        fault_events[i].code.name(),
        fault_events[i].phase,
        fault_events[i].response.name(),
        fault_events[i].at
    );
  check_eq(fault_events.size(), 0, "fault events");
  check_eq(xient_pgood_early, 0, "clocks with power good outside regulation");
  xient_pgood_watch = 1'b0;
  loop_finish();
endtask

// Start as a user would, and hold the low load
task automatic xient_start();
  bit ok;
  case_begin("xient_start");
  xient_start_up(48.0, ok);
  clocks(50 * ClocksPerUs);
  check(vout_volts > 0.99 * VoutTarget && vout_volts < 1.01 * VoutTarget, $sformatf(
        "Vout %.4f V at %.0f A", vout_volts, XientLoadLow));
  xient_finish();
  case_end();
endtask

// Step and release at one end of the input range
task automatic xient_vin_end(string name, real vin);
  bit     ok;
  real    deviation;
  real    settle;
  longint entries;
  case_begin(name);
  xient_start_up(vin, ok);
  if (ok) begin
    xient_step(XientLoadHigh, $sformatf("10 A to 50 A at %.0f V", vin), 1'b1, deviation, settle,
               entries);
    clocks(40 * ClocksPerUs);
    xient_step(XientLoadLow, $sformatf("50 A to 10 A at %.0f V", vin), 1'b0, deviation, settle,
               entries);
    xient_comp_report();
  end
  xient_finish();
  case_end();
endtask

task automatic xient_vin_low();
  xient_vin_end("xient_vin_low", XientVinLow);
endtask

task automatic xient_vin_high();
  xient_vin_end("xient_vin_high", XientVinHigh);
endtask

// First compensator words after each handback, and one entry per step
task automatic xient_handback();
  bit     ok;
  real    deviation;
  real    settle;
  longint entries;
  int     first;
  case_begin("xient_handback");
  xient_start_up(48.0, ok);
  if (ok) begin
    for (int n = 0; n < 2; n++) begin
      first = xient_words.size();
      xient_step(XientLoadHigh, $sformatf("step %0d up", n), 1'b0, deviation, settle, entries);
      check_eq(entries, 1, $sformatf("transient entries of step %0d up", n));
      clocks(40 * ClocksPerUs);
      xient_step(XientLoadLow, $sformatf("step %0d down", n), 1'b0, deviation, settle, entries);
      check_eq(entries, 1, $sformatf("transient entries of step %0d down", n));
      clocks(40 * ClocksPerUs);
    end
    foreach (xient_exits[i]) begin
      int last;
      last = -1;
      foreach (xient_words[j]) if (xient_words[j].at < xient_exits[i]) last = j;
      if (last >= 0)
        $display(
            "  handback %0d in clock %0d: last preloaded word %0d for duty %0d (sample %s the newest code), rewrite gives %0d",
            i,
            xient_exits[i],
            xient_words[last].duty,
            xient_words[last].preload_duty,
            xient_words[last].repeats ? "repeats" : "differs from",
            xient_words[last].expected
        );
    end
    foreach (xient_words[j])
    if (xient_words[j].repeats)
      check_eq(xient_words[j].duty, xient_words[j].preload_duty, $sformatf(
               "word of a repeated code after the preload, clock %0d", xient_words[j].at + 7));
    xient_comp_report();
    check_eq(xient_entries.size(), 4, "entries at the port of qd_transient");
  end
  xient_finish();
  case_end();
endtask

// Steps every 10 us, faster than the recovery
task automatic xient_repeat();
  bit     ok;
  longint count_before;
  longint count_after;
  longint stepped;
  real    deviation;
  real    settle_us;
  longint steps        [5];
  bit     busy         [5];
  case_begin("xient_repeat");
  xient_start_up(48.0, ok);
  if (ok) begin
    xient_count(count_before);
    xient_vout_min = 1.0e9;
    xient_vout_max = -1.0e9;
    xient_watch = 1'b1;
    for (int n = 0; n < 5; n++) begin
      tb_plant_load(n % 2 == 0 ? XientLoadHigh : XientLoadLow, XientStepSlew);
      stepped = cycle;
      steps[n] = cycle;
      busy[n] = xient_active_q;
      xient_band_last_out = cycle;
      clocks(10 * ClocksPerUs);
    end

    // Check that every step enters once. The unit re-arms only once Vout is back inside the exit
    // window, so a handback must leave the output there within 10 us, and a second entry in the
    // window of a step would be the opposite transient of its own handback.
    for (int n = 0; n < 5; n++) begin
      longint answer;
      int     count;
      answer = -1;
      count  = 0;
      foreach (xient_entries[i])
      if (xient_entries[i] >= steps[n] && xient_entries[i] < steps[n] + 10 * ClocksPerUs) begin
        if (answer < 0) answer = xient_entries[i];
        count++;
      end
      check_eq(count, 1, $sformatf("transient entries of step %0d", n));
      if (answer >= 0)
        $display(
            "  step %0d to %.0f A in clock %0d: entry %0d clocks after it",
            n,
            n % 2 == 0 ? XientLoadHigh : XientLoadLow,
            steps[n],
            answer - steps[n]
        );
      else
        $display(
            "  step %0d to %.0f A in clock %0d: no entry within 10 us, unit %s at the step",
            n,
            n % 2 == 0 ? XientLoadHigh : XientLoadLow,
            steps[n],
            busy[n] ? "active" : "idle"
        );
    end
    clocks((XientWindowUs - 10) * ClocksPerUs);
    xient_watch = 1'b0;
    foreach (xient_state_at[i])
    if (xient_state_at[i] >= steps[0])
      $display("    state %0d from clock %0d", xient_state_seen[i], xient_state_at[i]);
    xient_count(count_after);
    deviation = (xient_vout_max - VoutTarget > VoutTarget - xient_vout_min) ?
        xient_vout_max - VoutTarget : VoutTarget - xient_vout_min;
    settle_us = real'(xient_band_last_out - stepped) / real'(ClocksPerUs);
    $display(
        "  five steps 10 us apart: Vout %.4f to %.4f V, deviation %.1f mV, within 1%% %.1f us after the last (limit 30), %0d transient entries",
        xient_vout_min, xient_vout_max, 1000.0 * deviation, settle_us, count_after - count_before);
    check(settle_us <= XientSettleLimitUs, $sformatf(
          "%.1f us after the last step to stay within 1%%", settle_us));
    check(vout_volts > 0.99 * VoutTarget && vout_volts < 1.01 * VoutTarget, $sformatf(
          "Vout %.4f V at the end", vout_volts));
    check(count_after > count_before, "CNT_TRANSIENT did not count an entry");
    xient_comp_report();
  end
  xient_finish();
  case_end();
endtask

// Load step while the reference ramps
task automatic xient_soft_start();
  bit     reached;
  longint soft_at;
  longint regulate_at;
  longint pgood_at;
  case_begin("xient_soft_start");
  $display("  enable at 48 V and %.0f A from 0 V", XientLoadStart);
  xient_enable(48.0, XientLoadStart);
  wait_state(SeqSoftStart, 200 * ClocksPerUs, reached);
  soft_at = cycle;
  clocks(250 * ClocksPerUs);
  $display("  step %.0f A to %.0f A in soft start, state %s, Vout %.4f V", XientLoadStart,
           XientLoadHigh, regs_seq_state.name(), vout_volts);
  check(regs_seq_state == SeqSoftStart, $sformatf(
        "state %s at the step, expected SeqSoftStart", regs_seq_state.name()));
  tb_plant_load(XientLoadHigh, XientStepSlew);
  wait_state(SeqRegulate, 2300 * ClocksPerUs, reached);
  regulate_at = cycle;
  if (reached) begin
    $display("  regulate %.1f us after soft start began, Vout %.4f V",
             real'(regulate_at - soft_at) / 480.0, vout_volts);
    wait_pgood(1000, reached);
    pgood_at = cycle;
    if (reached) begin
      $display("  power good %.1f us after regulate, Vout %.4f V",
               real'(pgood_at - regulate_at) / 480.0, vout_volts);
      check(pgood_at - regulate_at >= longint'(XientPgoodDelay) * 1152, "power good before DELAY");
      check(vout_volts > 0.99 * VoutTarget && vout_volts < 1.01 * VoutTarget, $sformatf(
            "Vout %.4f V at power good", vout_volts));
    end
  end
  $display("  %0d transient entries, %0d fault events", xient_entries.size(), fault_events.size());
  xient_finish();
  case_end();
endtask

// Fast overvoltage pin while the transient response drives the gates
task automatic xient_fault();
  bit         ok;
  longint     limit;
  longint     pin_fine;
  longint     safe_fine;
  int         gates_high;
  bit         in_transient;
  log_entry_t entries      [$];
  int         overflow;
  case_begin("xient_fault");
  xient_start_up(48.0, ok);
  if (ok) begin
    check(response_table[FaultOvpFast] == RespLatch, "fast overvoltage response is not latch");
    fault_baseline();
    xient_comp_check = 1'b0;
    tb_plant_load(XientLoadHigh, XientStepSlew);
    limit = cycle + 20 * ClocksPerUs;
    while (!xient_active_q && cycle < limit) clocks(1);
    check(xient_active_q, "no transient entry within 20 us of the step");
    clocks(48);
    in_transient = u_dut.u_transient.ctrl_o.active === 1'b1;
    $display("  pin %0d clocks after the entry, transient %s, force_on %b",
             cycle - (xient_entries.size() > 0 ? xient_entries[$] : cycle),
             in_transient ? "active" : "idle", u_dut.u_transient.ctrl_o.force_on);
    check(in_transient, "transient no longer active at the pin");
    ovp_pin($urandom_range(15, 0), pin_fine);
    safe_wait(6'h3F, pin_fine, 64, safe_fine, gates_high);
    safe_report("fast overvoltage during the transient", pin_fine, safe_fine, gates_high, 0, 1'b1);
    clocks(20);
    u_comparators.ovp_force = 1'b0;
    check(u_dut.u_transient.ctrl_o.active !== 1'b1,
          "transient still active 20 clocks after the trip");
    limit = cycle + 100;
    while (fault_events.size() == 0 && cycle < limit) clocks(1);
    clocks(40);
    check(fault_events.size() >= 1, "no fault event");
    if (fault_events.size() >= 1)
      check(fault_events[0].code == FaultOvpFast && fault_events[0].response == RespLatch,
            $sformatf(
            "event %s %s, expected FaultOvpFast RespLatch",
            fault_events[0].code.name(),
            fault_events[0].response.name()
            ));
    log_drain(entries, overflow);
    check_eq(overflow, 0, "LOG_STATUS.OVERFLOW");
    check(entries.size() >= 1, "fault log empty");
    if (entries.size() >= 1)
      check_eq(entries[0].entry, log_word(FaultOvpFast, 0, RespLatch), "LOG_ENTRY of the trip");
    check_eq(fault, 1, "fault_o latched");
    check_eq(pgood, 0, "pgood_o after the trip");
    tb_plant_load(0.0, 0.0);
    clocks(20 * ClocksPerUs);
    if (safe_fine >= 0) check_held(6'h3F, safe_fine, "latch after 20 us");
  end
  xient_pgood_watch = 1'b0;
  case_end();
endtask

// Program the shedding thresholds in half codes of the current ADC
task automatic xient_phase_config(int add2);
  write_config(config_index("PH_CTRL"), 32'h0000_1001);
  write_config(config_index("PH_ADD12"), 32'(32) | (32'(add2) << 16));
  write_config(config_index("PH_ADD34"), 32'(480) | (32'(640) << 16));
  write_config(config_index("PH_ADD5"), 32'(800) | (32'(32) << 16));
  commit_and_wait($sformatf("phase management, ADD2 %0d", add2));
endtask

// Load step while a shed is pending
task automatic xient_shed();
  bit     ok;
  int     offsets         [6];
  longint requested;
  longint limit;
  longint stepped;
  longint all_at;
  bit     shed_seen;
  real    deviation;
  real    settle;
  longint entries;
  int     settled_entries;
  case_begin("xient_shed");
  xient_start_up(48.0, ok);
  if (ok) begin
    // Even offsets in the banks of every set on the way down
    foreach (offsets[k]) offsets[k] = 0;
    for (int mask = 6'h03; mask <= 6'h3F; mask = mask * 2 + 1) begin
      even_offsets(mask, offsets);
      offset_bank_write(mask, offsets);
    end

    // Shed to three phases at 10 A
    xient_phase_config(160);
    limit = cycle + 400 * ClocksPerUs;
    while (regs_active !== 6'h07 && cycle < limit) clocks(1);
    check_eq(regs_active, 6'h07, "active mask after shedding at 10 A");
    xient_active_seen.delete();
    xient_active_at.delete();
    xient_phase_watch = 1'b1;
    settled_entries   = xient_entries.size();
    clocks(200 * ClocksPerUs);
    $display(
        "  three phases at %.0f A: Vout %.4f V, duty %0d, active 0x%02h, %0d transient entries",
        XientLoadLow, vout_volts, comp_last_duty, regs_active,
        xient_entries.size() - settled_entries);
    foreach (xient_active_seen[i])
    $display("    active 0x%02h from clock %0d", xient_active_seen[i], xient_active_at[i]);
    check_eq(regs_active, 6'h07, "active mask before the shed request");

    // Raise the shed threshold of three phases above the load and step once the shed is pending
    xient_active_seen.delete();
    xient_active_at.delete();
    xient_load_at = -1;
    requested = cycle;
    xient_phase_config(384);
    limit = cycle + 10 * ClocksPerUs;
    while (!(xient_load_at > requested && xient_load_bank == 6'h03) && cycle < limit) clocks(1);
    check(xient_load_at > requested && xient_load_bank == 6'h03,
          "no bank load request for the shed to two phases");
    $display("  shed to 0x03 pending from clock %0d, step in clock %0d", xient_load_at, cycle);
    xient_step(XientLoadHigh, "10 A to 50 A with a shed pending", 1'b1, deviation, settle, entries);
    xient_phase_watch = 1'b0;
    all_at = -1;
    shed_seen = 1'b0;
    foreach (xient_active_seen[i]) begin
      $display("    active 0x%02h from clock %0d", xient_active_seen[i], xient_active_at[i]);
      if (xient_active_seen[i] == 6'h03) shed_seen = 1'b1;
      if (xient_active_seen[i] == 6'h3F && all_at < 0) all_at = xient_active_at[i];
    end
    check(!shed_seen, "the pending shed to 0x03 was applied");
    check(all_at >= 0, "the allowed phases never joined");
    if (all_at >= 0 && xient_entries.size() > 0) begin
      stepped = xient_entries[$];
      foreach (xient_entries[i])
      if (xient_entries[i] > requested) begin
        stepped = xient_entries[i];
        break;
      end
      $display("  every allowed phase active %0d clocks after the entry", all_at - stepped);
      check(all_at >= stepped && all_at - stepped <= 4, $sformatf(
            "phases joined %0d clocks after the entry", all_at - stepped));
    end
    check_eq(regs_active, 6'h3F, "active mask at 50 A");
    xient_comp_report();
  end
  xient_finish();
  case_end();
endtask

// Compensator bank commit that lands inside a transient
task automatic xient_commit();
  bit            ok;
  real           deviation;
  real           settle;
  longint        entries;
  longint        entry_delay;
  longint        length;
  longint        master;
  longint        step_at;
  longint        requested;
  longint        entry;
  longint        exit_at;
  longint        first_sample;
  logic   [31:0] status;
  case_begin("xient_commit");
  xient_start_up(48.0, ok);
  if (ok) begin
    for (int i = 0; i < 7; i++) write_config(config_index("CMP_B1_B0") + i, 32'(bank_codes[1][i]));
    commit_and_wait("bank 1 coefficients");

    // Trial step for the entry delay and the length of the transient
    xient_step(XientLoadHigh, "trial step up", 1'b0, deviation, settle, entries);
    entry_delay = -1;
    length = -1;
    if (xient_entries.size() > 0 && xient_exits.size() > 0) begin
      entry_delay = xient_entries[0] - (cycle - XientWindowUs * ClocksPerUs);
      length = xient_exits[0] - xient_entries[0];
    end
    $display("  trial: entry %0d clocks after the step, active for %0d clocks", entry_delay,
             length);
    check(entry_delay > 0 && length > 0, "trial step gave no transient");
    clocks(50 * ClocksPerUs);
    xient_step(XientLoadLow, "trial step down", 1'b0, deviation, settle, entries);
    clocks(100 * ClocksPerUs);

    // Request the swap so that the copy falls halfway through the transient
    if (entry_delay > 0 && length > 0) begin
      write_config(config_index("CMP_CTRL"), 32'h1);
      master = regs_master_start_at;
      while (regs_master_start_at == master) clocks(1);
      master = regs_master_start_at;
      clocks(4);
      request_commit(requested);
      step_at = master + longint'(regs_cfg.dpwm.period) - entry_delay - length / 2;
      if (step_at < cycle + 1) step_at = cycle + 1;
      while (cycle < step_at) clocks(1);
      xient_step(XientLoadHigh, "10 A to 50 A with a bank commit", 1'b1, deviation, settle,
                 entries);
      entry   = xient_entries.size() > 1 ? xient_entries[$] : -1;
      exit_at = xient_exits.size() > 1 ? xient_exits[$] : -1;
      foreach (xient_entries[i])
      if (xient_entries[i] > requested) begin
        entry = xient_entries[i];
        break;
      end
      foreach (xient_exits[i])
      if (xient_exits[i] > entry) begin
        exit_at = xient_exits[i];
        break;
      end
      $display("  commit requested in clock %0d, copied in clock %0d, transient from %0d to %0d",
               requested, regs_commit_at, entry, exit_at);
      check(regs_commit_at > entry && regs_commit_at < exit_at,
            "the copy did not fall inside the transient");
      check_eq(xient_bank_in_transient, 0, "clocks with bank 1 while the transient is active");

      // The swap belongs to the commit of the first sample after the handback
      first_sample = -1;
      foreach (xient_sample_at[i])
      if (first_sample < 0 && xient_sample_at[i] + 7 >= exit_at) first_sample = xient_sample_at[i];
      $display("  bank 1 from clock %0d, handback in clock %0d, first sample after it in clock %0d",
               xient_bank_at, exit_at, first_sample);
      check(first_sample >= 0, "no sample after the handback");
      check(xient_bank_at >= first_sample + 7 && xient_bank_at <= first_sample + 8, $sformatf(
            "bank changed in clock %0d, the commit of the first sample after the handback is clock %0d",
            xient_bank_at,
            first_sample + 7
            ));
      apb.read(AddrStatus, status);
      check_eq(status[23], 1, "STATUS.BANK after the handback");
    end
    xient_comp_report();
  end
  xient_finish();
  case_end();
endtask

// Step target from a shed state: two active phases at 10 A, then 10 A to 50 A
task automatic xient_two_phases();
  bit     ok;
  int     offsets   [6];
  longint limit;
  longint requested;
  longint entry;
  longint all_at;
  real    deviation;
  real    settle;
  longint entries;
  case_begin("xient_two_phases");
  xient_start_up(48.0, ok);
  if (ok) begin
    // Even offsets in the banks of every set on the way down
    foreach (offsets[k]) offsets[k] = 0;
    for (int mask = 6'h03; mask <= 6'h3F; mask = mask * 2 + 1) begin
      even_offsets(mask, offsets);
      offset_bank_write(mask, offsets);
    end

    // Shed to two phases at 10 A and settle there
    xient_phase_config(384);
    limit = cycle + 800 * ClocksPerUs;
    while (regs_active !== 6'h03 && cycle < limit) clocks(1);
    check_eq(regs_active, 6'h03, "active mask after shedding at 10 A");
    clocks(200 * ClocksPerUs);
    $display("  two phases at %.0f A: Vout %.4f V, duty %0d, active 0x%02h, %0d transient entries",
             XientLoadLow, vout_volts, comp_last_duty, regs_active, xient_entries.size());
    check_eq(regs_active, 6'h03, "active mask before the step");

    // Step and watch the phases join
    xient_active_seen.delete();
    xient_active_at.delete();
    xient_phase_watch = 1'b1;
    requested = cycle;
    xient_step(XientLoadHigh, "10 A to 50 A from two phases", 1'b1, deviation, settle, entries);
    xient_phase_watch = 1'b0;
    entry = -1;
    foreach (xient_entries[i])
    if (entry < 0 && xient_entries[i] > requested) entry = xient_entries[i];
    all_at = -1;
    foreach (xient_active_seen[i]) begin
      $display("    active 0x%02h from clock %0d", xient_active_seen[i], xient_active_at[i]);
      if (xient_active_seen[i] == 6'h3F && all_at < 0) all_at = xient_active_at[i];
    end
    check(entry >= 0, "no transient entry after the step");
    check(all_at >= 0, "the allowed phases never joined");
    if (entry >= 0 && all_at >= 0) begin
      $display("  every allowed phase active %0d clocks after the entry", all_at - entry);
      check(all_at >= entry && all_at - entry <= 4, $sformatf(
            "phases joined %0d clocks after the entry", all_at - entry));
    end
    check_eq(regs_active, 6'h3F, "active mask at 50 A");
    xient_comp_report();
  end
  xient_finish();
  case_end();
endtask
