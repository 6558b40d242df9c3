// Sequencer tests

// Plant figures over a window of the sequence. Phase currents are taken up to the end of the
// ramp, because the handover then moves the channels into continuous conduction, where the
// ripple of a lightly loaded phase crosses zero.
bit  seq_watch = 1'b0;
bit  seq_ramp_over = 1'b0;
real seq_vout_min;
real seq_vout_max;
real seq_iph_min;
real seq_handover_iph_min;

always @(posedge clk) begin
  if (seq_watch) begin
    if (vout_volts < seq_vout_min) seq_vout_min = vout_volts;
    if (vout_volts > seq_vout_max) seq_vout_max = vout_volts;
    if (u_seq_expect.done_at >= 0) seq_ramp_over = 1'b1;
    foreach (iph_amps[k]) begin
      if (!seq_ramp_over && iph_amps[k] < seq_iph_min) seq_iph_min = iph_amps[k];
      if (seq_ramp_over && iph_amps[k] < seq_handover_iph_min) seq_handover_iph_min = iph_amps[k];
    end
  end
end

function automatic void seq_window();
  seq_vout_min = 1.0e9;
  seq_vout_max = -1.0e9;
  seq_iph_min = 1.0e9;
  seq_handover_iph_min = 1.0e9;
  seq_ramp_over = 1'b0;
  seq_watch = 1'b1;
endfunction

// Start the loop from a prebiased output with the sequencer settings of a case, the
// expectation FSM following
task automatic seq_start(real vin, real load, real vout, logic [31:0] ramp_word,
                         logic [31:0] pgood_word, bit enable = 1'b1);
  if (!load_expectations()) return;
  progress_on = 1'b1;
  path_check_on = 1'b0;
  u_seq_expect.enabled = 1'b0;
  reset_dut();
  starts_at_reset = regs_master_starts;
  check(tb_plant_start(vin, load, vout, int'($urandom)) == 0, "plant start failed");
  tb_plant_overvoltage(0.0, 0.0);
  tb_plant_saturation(-1);
  tb_plant_winding_fault(-1, 1.0);
  tb_plant_spikes(0.0, 0.0, 0.0, 0.0);
  regs_model_reset();
  observer_clear();
  fault_events.delete();
  u_comparators.ocp_force   = '0;
  u_comparators.ovp_force   = 1'b0;
  u_inverter.spike_permille = 0;
  u_vout_adc.clear();
  u_vout_adc.latency   = 20;
  u_vout_adc.noise_lsb = 0.0;
  u_aux_adc.clear();
  u_aux_adc.latency = 16;
  iph_adc_setup(10, 0.0);
  u_gates.clear_history();
  u_gates.check_dead = 1'b1;
  u_gates.dead_rise = 96;
  u_gates.dead_fall = 64;
  u_gates.check_min_on = 1'b1;
  u_gates.min_on = 320;
  u_gates.min_off = 320;
  track_valid = 1'b0;
  track_code = '0;
  reset_responses();
  for (int i = 0; i < 7; i++) write_config(config_index("CMP_B0_B0") + i, 32'(bank_codes[0][i]));
  write_config(config_index("CMP_VREF"), vref_code(VoutTarget));
  write_config(config_index("SEQ_RAMP"), ramp_word);
  write_config(config_index("SEQ_PGOOD"), pgood_word);
  write_config(config_index("FLT_HICCUP"), flt_hiccup_word);
  commit_and_wait("sequencer configuration");
  apb.write(AddrIrqEnable, IrqAll);
  u_seq_expect.restart();
  u_seq_expect.enabled = 1'b1;
  if (enable) begin
    apb.write(AddrCtrl, CtrlEn);
    ctrl_keep = CtrlEn;
  end
endtask

// Wait for a sequencer state at the register port, up to a limit
task automatic wait_state(seq_state_e state, longint limit_clocks, output bit ok);
  longint limit;
  limit = cycle + limit_clocks;
  while (regs_seq_state != state && cycle < limit) clocks(1);
  ok = regs_seq_state == state;
  if (!ok)
    error($sformatf(
          "state %s, %s not reached within %0d clocks",
          regs_seq_state.name(),
          state.name(),
          limit_clocks
          ));
endtask

// Wait for power good and report how long it took. The output lags a fast reference ramp,
// so a case checks the output once power good has risen.
task automatic wait_pgood(longint limit_us, output bit ok);
  longint from;
  from = cycle;
  while (pgood !== 1'b1 && cycle < from + limit_us * ClocksPerUs) clocks(1);
  ok = pgood === 1'b1;
  if (ok) $display("  power good %.1f us after the wait started", real'(cycle - from) / 480.0);
  else error($sformatf("no power good within %0d us", limit_us));
endtask

// Close a sequencer case with the figures of the expectation FSM
function automatic void seq_expect_report();
  $display(
      "  expectation FSM: %0d transitions, %0d reference checks, %0d power-good clocks, %0d deviations",
      u_seq_expect.transitions, u_seq_expect.vref_checks, u_seq_expect.pgood_checks,
      u_seq_expect.errors);
  check(u_seq_expect.transitions > 0, "expectation FSM saw no transition");
  check(u_seq_expect.vref_checks > 0, "expectation FSM checked no reference step");
  foreach (fault_events[i])
  $display(
      "  event %0d: %s phase %0d %s in clock %0d",
      i,
      fault_events[i].code.name(),
      fault_events[i].phase,
      fault_events[i].response.name(),
      fault_events[i].at
  );
  $display("  %0d update points, %0d missed", dpwm_updates, dpwm_missed);
  check_eq(dpwm_missed, 0, "missed updates");
endfunction

task automatic test_seq();
  run_case("seq_cold_start");
  run_case("seq_prebias_below");
  run_case("seq_prebias_above");
  run_case("seq_track_margin");
  run_case("seq_stop_restart");
  run_case("seq_start_full_load");
endtask

`TB_CASE_PROCESS(seq_cold_start)
`TB_CASE_PROCESS(seq_prebias_below)
`TB_CASE_PROCESS(seq_prebias_above)
`TB_CASE_PROCESS(seq_track_margin)
`TB_CASE_PROCESS(seq_stop_restart)
`TB_CASE_PROCESS(seq_start_full_load)

// Cold start from 0 V with the reset ramp and power-good delay, then soft stop
task automatic seq_cold_start();
  bit     ok;
  longint expect_periods;
  longint regulate_at;
  case_begin("seq_cold_start");
  seq_start(48.0, 5.0, 0.0, 32'h0F00_03C0, 32'h0190_0096);
  path_enable();
  wait_state(SeqRegulate, 2300 * ClocksPerUs, ok);
  expect_periods = (longint'(vref_code(VoutTarget)) + 959) / 960;
  $display("  soft start: %0d master periods from %0d (expected %0d from 0 V)",
           u_seq_expect.softstart_periods, u_seq_expect.start_level, expect_periods);
  check(
      u_seq_expect.softstart_periods >= expect_periods &&
        u_seq_expect.softstart_periods <= expect_periods + 2,
      "soft start length");
  regulate_at = cycle;
  wait_pgood(3000, ok);

  // Let the expectation FSM see the clock in which power good rose
  clocks(3);
  $display(
      "  power good %0.1f us after regulate (DELAY 400 periods), FSM predicted clock %0d, rose in %0d, Vout %.3f V",
      real'(cycle - regulate_at) / 480.0, u_seq_expect.pgood_expect_at, u_seq_expect.pgood_rise_at,
      vout_volts);
  check(vout_volts > 0.98 * VoutTarget && vout_volts < 1.02 * VoutTarget, $sformatf(
        "Vout %.3f V at power good", vout_volts));
  check_eq(fault_events.size(), 0, "fault events in the start");
  check(
      u_seq_expect.pgood_rise_at >= 0 && u_seq_expect.pgood_expect_at >= 0 &&
        u_seq_expect.pgood_rise_at - u_seq_expect.pgood_expect_at <= 2 &&
        u_seq_expect.pgood_expect_at - u_seq_expect.pgood_rise_at <= 2,
      "power good off its predicted clock");
  loop_finish();

  // Soft stop to 0 at four times the reset step
  expect_periods = (longint'(vref_code(VoutTarget)) + 3839) / 3840;
  u_seq_expect.softstop_periods = 0;
  apb.write(AddrCtrl, 32'h0);
  ctrl_keep = 32'h0;
  path_check_on = 1'b0;
  wait_state(SeqOff, 700 * ClocksPerUs, ok);
  $display("  soft stop: %0d master periods (expected %0d), Vout %.3f V at the end",
           u_seq_expect.softstop_periods, expect_periods, vout_volts);
  check(
      u_seq_expect.softstop_periods >= expect_periods &&
        u_seq_expect.softstop_periods <= expect_periods + 2,
      "soft stop length");
  check(vout_volts < 0.1 * VoutTarget, "Vout above 10% of the target at the end of soft stop");
  clocks(20);
  check(hs === '0 && ls === '0, "gates on after soft stop");
  check_eq(pgood, 0, "pgood_o after soft stop");
  seq_expect_report();
  case_end();
endtask

// Prebias below the target: soft start from the measured output, which is never discharged
task automatic seq_prebias_below();
  bit  ok;
  real prebias;
  case_begin("seq_prebias_below");
  prebias = 6.0;
  seq_start(48.0, 1.0, prebias, 32'h03C0_0F00, 32'h0028_0096, 1'b0);
  seq_window();
  apb.write(AddrCtrl, CtrlEn);
  ctrl_keep = CtrlEn;
  wait_state(SeqSoftStart, 100 * ClocksPerUs, ok);
  wait_state(SeqRegulate, 600 * ClocksPerUs, ok);
  seq_watch = 1'b0;
  $display(
      "  prebias %.3f V: soft start from reference code %.2f, Vout %.4f to %.4f V, lowest phase current %.3f A in the ramp, %.3f A in the handover",
      prebias, real'(u_seq_expect.start_level) / 256.0, seq_vout_min, seq_vout_max, seq_iph_min,
      seq_handover_iph_min);
  check(seq_vout_min >= prebias - 0.05, "output discharged below the prebias by more than 50 mV");
  check(seq_iph_min >= -0.5, "negative phase current below -0.5 A in the soft-start ramp");
  wait_pgood(3000, ok);
  check(vout_volts > 0.99 * VoutTarget && vout_volts < 1.01 * VoutTarget, $sformatf(
        "Vout %.3f V at power good", vout_volts));
  check_eq(fault_events.size(), 0, "fault events");
  seq_expect_report();
  case_end();
endtask

// Prebias above the target: the reference starts at the target and the output falls to it
task automatic seq_prebias_above();
  bit  ok;
  real prebias;
  case_begin("seq_prebias_above");
  prebias = 13.0;
  seq_start(48.0, 10.0, prebias, 32'h03C0_03C0, 32'h0028_0096, 1'b0);
  seq_window();
  apb.write(AddrCtrl, CtrlEn);
  ctrl_keep = CtrlEn;
  wait_state(SeqSoftStart, 100 * ClocksPerUs, ok);
  clocks(2);
  check_eq(u_seq_expect.start_level, vref_code(VoutTarget),
           "soft start reference above the target");
  wait_state(SeqRegulate, 600 * ClocksPerUs, ok);
  seq_watch = 1'b0;
  $display(
      "  prebias %.3f V: Vout %.4f to %.4f V in soft start, lowest phase current %.3f A in the ramp, %.3f A in the handover",
      prebias, seq_vout_min, seq_vout_max, seq_iph_min, seq_handover_iph_min);
  check(seq_vout_max <= prebias + 0.02, "output rose above the prebias");
  check(seq_iph_min >= -0.5, "output discharged through the low side (phase current below -0.5 A)");
  check(seq_vout_min >= 0.98 * VoutTarget, "output fell more than 2% below the target");
  wait_pgood(3000, ok);
  check(vout_volts > 0.99 * VoutTarget && vout_volts < 1.01 * VoutTarget, $sformatf(
        "Vout %.3f V at power good", vout_volts));
  check_eq(fault_events.size(), 0, "fault events");
  seq_expect_report();
  case_end();
endtask

// Margining up and down, then tracking below the target and its release
task automatic seq_track_margin();
  bit ok;
  case_begin("seq_track_margin");
  seq_start(48.0, 10.0, 12.0, 32'h03C0_03C0, 32'h0028_0096);
  wait_state(SeqRegulate, 300 * ClocksPerUs, ok);
  clocks(300 * ClocksPerUs);

  // Margin +30 codes, ramped in 8 periods
  config_now("SEQ_MARGIN", 32'h0000_001E);
  clocks(200 * ClocksPerUs);
  $display("  margin +30 codes: Vout %.4f V, reference %.2f codes", vout_volts,
           real'(comp_vref) / 256.0);
  check(vout_volts > 12.12 - 0.04 && vout_volts < 12.12 + 0.04, "Vout after margining up");
  check_eq(pgood, 1, "pgood_o after margining up");
  config_now("SEQ_MARGIN", 32'h0000_0FE2);
  clocks(200 * ClocksPerUs);
  $display("  margin -30 codes: Vout %.4f V", vout_volts);
  check(vout_volts > 11.88 - 0.04 && vout_volts < 11.88 + 0.04, "Vout after margining down");
  config_now("SEQ_MARGIN", 32'h0001_0000);

  // Tracking input below the target, raised above it, then released
  track_code  = 12'd2750;
  track_valid = 1'b1;
  clocks(300 * ClocksPerUs);
  $display("  tracking at 11.0 V: Vout %.4f V", vout_volts);
  check(vout_volts > 10.96 && vout_volts < 11.04, "Vout does not follow the tracking input");
  for (int code = 2750; code <= 3100; code += 10) begin
    track_code = 12'(code);
    clocks(1250);
  end
  clocks(200 * ClocksPerUs);
  $display("  tracking above the target: Vout %.4f V", vout_volts);
  check(vout_volts > 11.96 && vout_volts < 12.04, "Vout above the target with tracking above it");
  track_code = 12'd2750;
  clocks(300 * ClocksPerUs);
  track_valid = 1'b0;
  clocks(300 * ClocksPerUs);
  $display("  tracking released: Vout %.4f V", vout_volts);
  check(vout_volts > 11.96 && vout_volts < 12.04, "Vout after the tracking input is released");
  check_eq(fault_events.size(), 0, "fault events");
  seq_expect_report();
  case_end();
endtask

// Enable dropped in soft start and returned in soft stop: no rearm, the ramp turns around
task automatic seq_stop_restart();
  bit     ok;
  longint rearm_at;
  case_begin("seq_stop_restart");
  seq_start(48.0, 5.0, 3.0, 32'h0F00_0F00, 32'h0028_0096);
  wait_state(SeqSoftStart, 100 * ClocksPerUs, ok);
  rearm_at = dpwm_rearm_at;
  clocks(100 * ClocksPerUs);
  apb.write(AddrCtrl, 32'h0);
  ctrl_keep = 32'h0;
  wait_state(SeqSoftStop, 10, ok);
  clocks(50 * ClocksPerUs);
  apb.write(AddrCtrl, CtrlEn);
  ctrl_keep = CtrlEn;
  wait_state(SeqSoftStart, 10, ok);
  check_eq(dpwm_rearm_at, rearm_at, "rearm pulses after soft stop turned into soft start");
  wait_state(SeqRegulate, 600 * ClocksPerUs, ok);
  wait_pgood(3000, ok);
  check(vout_volts > 0.98 * VoutTarget && vout_volts < 1.02 * VoutTarget, $sformatf(
        "Vout %.3f V after the restart", vout_volts));
  check_eq(fault_events.size(), 0, "fault events");
  seq_expect_report();
  case_end();
endtask

// Hiccup and restart
task automatic test_hiccup();
  run_case("hiccup_clamp_restart");
  run_case("hiccup_retry_latch");
endtask

`TB_CASE_PROCESS(hiccup_clamp_restart)
`TB_CASE_PROCESS(hiccup_retry_latch)

// First high-side rise of every phase after a clock, with its own period start. A rise in the
// clock of a period start is seen here before the observer records that start, so the check
// takes the distance modulo the period.
longint first_rise      [6];
longint first_fall      [6];
longint first_start     [6];
bit     first_on = 1'b0;
longint first_after = 0;

always @(negedge clk) begin
  #4;
  if (first_on) begin
    for (int k = 0; k < 6; k++) begin
      if (first_rise[k] < 0 && u_gates.hs_q[k] && u_gates.hs_rise[k] >= first_after * FineSteps) begin
        first_rise[k]  = u_gates.hs_rise[k];
        first_start[k] = dpwm_period_start_at[k];
      end
      if (first_rise[k] >= 0 && first_fall[k] < 0 && !u_gates.hs_q[k])
        first_fall[k] = u_gates.hs_fall[k];
    end
  end
end

// Follow the duty words of an input-limited loop. Only the output history is held at the
// limit, so u dips below u_max by the filter's answer to each fall of the error and returns to
// it, and the observer already checks every word against the model. The clamp is judged here:
// it must be reached, never passed, and every word with the input-limited flag must sit exactly
// at PWM_DUTY_LIM.MAX.
task automatic clamp_watch(longint span, int duty_max);
  longint stop_at;
  longint words_seen;
  int     words;
  int     at_clamp;
  int     limited;
  int     limited_off;
  int     highest;
  int     lowest;
  stop_at = cycle + span;
  words_seen = comp_words;
  words = 0;
  at_clamp = 0;
  limited = 0;
  limited_off = 0;
  highest = 0;
  lowest = 65535;
  while (cycle < stop_at) begin
    bit flag;
    int word;
    clocks(1);
    if (comp_words == words_seen) continue;
    words_seen = comp_words;
    flag = comp_input_limited;

    // The word of this sample leaves three clocks after u
    clocks(4);
    word = comp_last_word;
    words++;
    if (word == duty_max) at_clamp++;
    if (word > highest) highest = word;
    if (word < lowest) lowest = word;
    if (flag) begin
      limited++;
      if (word != duty_max) limited_off++;
    end
  end
  $display("  Vin 16.5 V: %0d duty words from %0d to %0d (clamp %0d), %0d at the clamp, %0d input-limited, Vout %.3f V",
           words, lowest, highest, duty_max, at_clamp, limited, vout_volts);
  check(words > 0, "no duty word at 16.5 V input");
  check_eq(highest, duty_max, "largest duty word at 16.5 V input");
  check(limited > 0, "input-limited flag never set at 16.5 V input");
  check_eq(limited_off, 0, "input-limited words away from the clamp");
endtask

// A hiccup with the duty at its clamp: Vin at 16.5 V holds the duty at its limit, a cycle-by-cycle
// trip starts the wait, Vin returns during it, and the restart re-arms each channel at its own
// boundary with a duty from the preload
task automatic hiccup_clamp_restart();
  bit      ok;
  longint  last_pin;
  longint  trip_at;
  int      duty_max;
  status_t status;
  case_begin("hiccup_clamp_restart");
  duty_max = int'(config_words[config_index("PWM_DUTY_LIM")].reset[31:16]);
  seq_start(16.5, 5.0, 11.0, 32'h03C0_03C0, 32'h0028_0096);
  wait_state(SeqRegulate, 600 * ClocksPerUs, ok);
  clocks(350 * ClocksPerUs);
  clamp_watch(50 * ClocksPerUs, duty_max);

  // Read the word in use 400 us into regulation, as the case first did
  $display("  Vin 16.5 V: duty word %0d (clamp %0d), Vout %.3f V", comp_last_word, duty_max,
           vout_volts);
  check(comp_last_word >= duty_max, "duty not at its clamp at 16.5 V input");
  fault_baseline();

  // Two limited periods on phase 0
  ocp_pulses(0, int'(config_words[config_index("FLT_OCP")].reset[11:8]), 7, last_pin);
  trip_at = cycle;
  clocks(40);
  check(
      fault_events.size() >= 1 && fault_events[0].code == FaultOcp &&
        fault_events[0].response == RespHiccup,
      "no hiccup from the cycle-by-cycle limit");
  status_read(status);
  check(status.state == SeqHiccupWait, $sformatf("state %s in the hiccup wait", status.state.name()
        ));
  tb_plant_vin(48.0);

  // Restart: every channel starts at its own period boundary, one after the other
  foreach (first_rise[k]) begin
    first_rise[k]  = -1;
    first_fall[k]  = -1;
    first_start[k] = -1;
  end
  first_after = cycle;
  first_on = 1'b1;
  wait_state(SeqSoftStart, longint'(flt_hiccup_word[15:0] + 8) * 1250, ok);
  clocks(10 * 1250);
  first_on = 1'b0;
  for (int k = 0; k < 6; k++) begin
    $display(
        "  phase %0d: first pulse from %0d.%0d, %0d fine steps, its period start in clock %0d", k,
        first_rise[k] / 16, first_rise[k] % 16, first_fall[k] - first_rise[k], first_start[k]);
    check(first_rise[k] >= 0, $sformatf("phase %0d did not restart", k));
    check(
        first_start[k] >= 0 && first_rise[k] / 16 - first_start[k] >= 0 &&
          (first_rise[k] / 16 - first_start[k]) % longint'(regs_cfg.dpwm.period) <= 16,
        $sformatf("phase %0d first pulse not at its own period start", k));
    check(first_fall[k] - first_rise[k] < 19200 * duty_max / 65536 - 320, $sformatf(
          "phase %0d first pulse at the stale clamp duty", k));
    for (int j = 0; j < k; j++)
    check(first_rise[j] / 16 != first_rise[k] / 16, $sformatf(
          "phases %0d and %0d re-armed in the same clock", j, k));
  end
  wait_state(SeqRegulate, 600 * ClocksPerUs, ok);
  wait_pgood(3000, ok);
  $display("  after the restart: Vout %.3f V, state %s", vout_volts, regs_seq_state.name());
  check(vout_volts > 0.98 * VoutTarget && vout_volts < 1.02 * VoutTarget,
        "Vout not regulated after the restart");
  check_eq(fault_events.size(), 1, "fault events besides the one trip");
  plant_records(1'b1);
  check_eq(u_gates.overlaps, 0, "gate overlaps");
  case_end();
endtask

// A fault that stays: three hiccup restarts, then the latch, released by FAULT_CLR
task automatic hiccup_retry_latch();
  bit      ok;
  longint  limit;
  status_t status;
  int      retry_limit;
  case_begin("hiccup_retry_latch");
  retry_limit = int'(flt_hiccup_word[19:16]);
  seq_start(48.0, 10.0, 12.0, 32'h03C0_03C0, 32'h0028_0096);
  wait_state(SeqRegulate, 600 * ClocksPerUs, ok);
  clocks(100 * ClocksPerUs);
  fault_baseline();
  u_comparators.ocp_force[0] = 1'b1;
  limit = cycle + 3000 * ClocksPerUs;
  while (regs_seq_state != SeqLatched && cycle < limit) clocks(100);
  u_comparators.ocp_force[0] = 1'b0;
  clocks(40);
  foreach (fault_events[i])
    $display(
        "  event %0d: %s phase %0d %s in clock %0d",
        i,
        fault_events[i].code.name(),
        fault_events[i].phase,
        fault_events[i].response.name(),
        fault_events[i].at
    );
  check_eq(fault_events.size(), retry_limit + 1, "trips until the latch");
  foreach (fault_events[i])
    check(
        fault_events[i].code == FaultOcp && fault_events[i].phase == 0 &&
          fault_events[i].response == (i < retry_limit ? RespHiccup : RespLatch),
        $sformatf("event %0d is not the expected %s", i, i < retry_limit ? "hiccup" : "latch"));
  status_read(status);
  check(status.state == SeqLatched, $sformatf("state %s after the retries", status.state.name()));
  check_eq(fault, 1, "fault_o latched");
  clocks(50 * ClocksPerUs);
  check(hs === '0 && ls === '0, "gates on while latched");

  // Release by FAULT_CLR and restart
  apb.write(AddrCtrl, ctrl_keep | CtrlFaultClr);
  wait_state(SeqRegulate, 600 * ClocksPerUs, ok);
  wait_pgood(3000, ok);
  check_eq(fault, 0, "fault_o after FAULT_CLR");
  check(vout_volts > 0.98 * VoutTarget && vout_volts < 1.02 * VoutTarget,
        "Vout not regulated after the latch release");
  seq_expect_report();
  case_end();
endtask

// Debug trace of the sequencer, one line per master period between two clocks
longint seq_trace_from = -1;
longint seq_trace_to = -1;
real    seq_trace_peak[6];
int     seq_trace_ocp[6];

initial begin
  void'($value$plusargs("SEQ_TRACE_FROM=%d", seq_trace_from));
  void'($value$plusargs("SEQ_TRACE_TO=%d", seq_trace_to));
  foreach (seq_trace_peak[k]) seq_trace_peak[k] = -1.0e9;
end

always @(posedge clk) begin
  if (seq_trace_from >= 0 && cycle >= seq_trace_from && cycle <= seq_trace_to) begin
    foreach (iph_amps[k]) begin
      if (iph_amps[k] > seq_trace_peak[k]) seq_trace_peak[k] = iph_amps[k];
      if (ocp_cmp[k]) seq_trace_ocp[k]++;
    end
    if (u_dut.timebase.master_start) begin
      $display(
          "TRACE %0d st %0d vref %0d vout %.3f cd %0d use %0d %0d %0d %0d %0d %0d pk %.1f %.1f %.1f %.1f %.1f %.1f ocp %0d%0d%0d%0d%0d%0d de %b kill %b arm %b tr %b load %.1f",
          cycle, u_dut.seq_ctrl.state, u_dut.seq_ctrl.vref, vout_volts, u_dut.common_duty.duty,
          u_dut.duty_in_use[0], u_dut.duty_in_use[1], u_dut.duty_in_use[2], u_dut.duty_in_use[3],
          u_dut.duty_in_use[4], u_dut.duty_in_use[5], seq_trace_peak[0], seq_trace_peak[1],
          seq_trace_peak[2], seq_trace_peak[3], seq_trace_peak[4], seq_trace_peak[5],
          seq_trace_ocp[0], seq_trace_ocp[1], seq_trace_ocp[2], seq_trace_ocp[3], seq_trace_ocp[4],
          seq_trace_ocp[5], u_dut.gate_ctrl.diode_emulation, u_dut.gate_ctrl.kill,
          u_dut.armed, u_dut.transient.active, tb_plant_iload());
      foreach (seq_trace_peak[k]) begin
        seq_trace_peak[k] = -1.0e9;
        seq_trace_ocp[k]  = 0;
      end
    end
  end
end

// Start into a 60 A constant-current load from a 12 V output with no inductor current
task automatic seq_start_full_load();
  bit ok;
  case_begin("seq_start_full_load");
  seq_start(48.0, 60.0, 12.0, 32'h03C0_03C0, 32'h0028_0096, 1'b0);
  seq_window();
  apb.write(AddrCtrl, CtrlEn);
  ctrl_keep = CtrlEn;
  wait_state(SeqRegulate, 600 * ClocksPerUs, ok);
  seq_watch = 1'b0;
  $display("  start at 60 A: Vout %.4f to %.4f V until regulate, lowest phase current %.3f A",
           seq_vout_min, seq_vout_max, seq_iph_min);
  if (ok) wait_pgood(3000, ok);
  check(vout_volts > 0.99 * VoutTarget && vout_volts < 1.01 * VoutTarget, $sformatf(
        "Vout %.3f V at the end of the start", vout_volts));
  check_eq(fault_events.size(), 0, "fault events");
  seq_expect_report();
  case_end();
endtask
