// Reference feed-forward review cases

task automatic test_review();
  run_case("review_stop_from_soft_start");
  run_case("review_stop_from_diode_emulation");
  run_case("review_margin_in_diode_emulation");
endtask

`TB_CASE_PROCESS(review_stop_from_soft_start)
`TB_CASE_PROCESS(review_stop_from_diode_emulation)
`TB_CASE_PROCESS(review_margin_in_diode_emulation)

// Enable dropped late in a cold soft start at light load. Soft stop ends diode emulation at
// once, so the channels run in continuous conduction on the duty that the loop holds in
// discontinuous conduction, and the follow flag then moves that duty with the falling reference.
// The soft stop must still run to SeqOff with no fault and no missed update, and the output must
// follow the reference within the power-good window.
task automatic review_stop_from_soft_start();
  bit            ok;
  bit            fault_state;
  longint        limit;
  longint        vref_at_stop;
  longint        periods_low;
  longint        periods_high;
  int            u_at_stop;
  int            u_continuous;
  real           vout_at_stop;
  real           gap;
  real           gap_max;
  logic   [31:0] ramp_word;
  case_begin("review_stop_from_soft_start");

  // Start at the reset step and stop at four times it, or at +REVIEW_RAMP
  ramp_word = 32'h0F00_03C0;
  void'($value$plusargs("REVIEW_RAMP=%h", ramp_word));
  seq_start(48.0, 5.0, 0.0, ramp_word, 32'h0190_0096);
  path_enable();
  wait_state(SeqSoftStart, 100 * ClocksPerUs, ok);

  // Wait for the reference to pass 11.6 V while the ramp still runs
  limit = cycle + 2500 * ClocksPerUs;
  while (longint'(u_dut.u_comp.vref_i) < 2900 * 256 && regs_seq_state == SeqSoftStart &&
         cycle < limit)
    clocks(1);
  check(regs_seq_state == SeqSoftStart, $sformatf(
        "state %s before the enable fell, SeqSoftStart expected", regs_seq_state.name()));
  check(dut_diode_emulation_on(), "no channel in diode emulation before the enable fell");

  // Drop the enable and record the starting point of soft stop
  vref_at_stop = longint'(u_dut.u_comp.vref_i);
  u_at_stop = int'(u_dut.u_comp.duty_o.duty);
  vout_at_stop = vout_volts;
  u_continuous = int'((longint'(vout_at_stop * 250.0) * 16 * 22370) / 65536);
  $display("  enable falls: vref %.2f codes, Vout %.3f V, u %0d, continuous duty of Vout %0d",
           real'(vref_at_stop) / 256.0, vout_at_stop, u_at_stop, u_continuous);
  u_seq_expect.softstop_periods = 0;
  apb.write(AddrCtrl, 32'h0);
  ctrl_keep = 32'h0;
  path_check_on = 1'b0;
  wait_state(SeqSoftStop, 20, ok);
  seq_window();

  // Follow soft stop to its end, watching for a fault state and the gap to the reference
  fault_state = 1'b0;
  gap_max = 0.0;
  limit = cycle + 800 * ClocksPerUs;
  while (regs_seq_state != SeqOff && cycle < limit) begin
    if (regs_seq_state inside {SeqHiccupWait, SeqLatched}) fault_state = 1'b1;
    gap = real'(u_dut.u_comp.vref_i) / 256.0 * 0.004 - vout_volts;
    if (gap > gap_max) gap_max = gap;
    clocks(1);
  end
  seq_watch = 1'b0;
  periods_low = (vref_at_stop + 3839) / 3840;
  periods_high = (vref_at_stop + 2 * 3840 + 3839) / 3840 + 2;
  $display(
      "  soft stop: %0d master periods (%0d to %0d expected), Vout %.3f to %.3f V, at most %.3f V below the reference, %.3f V at the end",
      u_seq_expect.softstop_periods, periods_low, periods_high, seq_vout_min, seq_vout_max,
      gap_max, vout_volts);
  check(!fault_state, "soft stop left for a hiccup or a latch");
  check(gap_max < 0.6, $sformatf(
        "Vout %.3f V below the reference, outside the power-good window of 600 mV", gap_max));
  check(regs_seq_state == SeqOff, $sformatf(
        "state %s at the end, SeqOff expected", regs_seq_state.name()));
  check(
      u_seq_expect.softstop_periods >= periods_low && u_seq_expect.softstop_periods <= periods_high,
      "soft stop length");
  check(vout_volts < 0.1 * VoutTarget, "Vout above 10% of the target at the end of soft stop");
  check_eq(fault_events.size(), 0, "fault events in soft stop");
  clocks(20);
  check(hs === '0 && ls === '0, "gates on after soft stop");
  seq_expect_report();
  case_end();
endtask

// Enable dropped in regulation while phase management holds the channels in diode emulation at
// light load. Leaving regulate ends diode emulation with no exit preload, and the follow flag
// moves the discontinuous duty with the falling reference. The soft stop must still run to
// SeqOff with no fault, and the output must follow the reference within the power-good window.
task automatic review_stop_from_diode_emulation();
  bit     ok;
  bit     de_on;
  bit     fault_state;
  longint limit;
  longint vref_at_stop;
  longint periods_low;
  longint periods_high;
  int     u_at_stop;
  real    vout_at_stop;
  real    gap;
  real    gap_max;
  real    iph_low;
  longint starts_from;
  longint stop_periods;
  case_begin("review_stop_from_diode_emulation");
  coupled_start(LoadNominal);
  clocks(settle_us * ClocksPerUs);

  // Enter diode emulation at 1.5 A with the settings of diode_emulation_light
  write_light_load_settings();
  write_config(config_index("SEQ_RAMP"), 32'h0F00_03C0);
  commit_and_wait("phase management, diode emulation and stop step");
  fault_events.delete();
  tb_plant_load(1.5, 0.05);
  clocks(1500 * ClocksPerUs);
  diode_emulation_read(de_on);
  check(de_on, "diode emulation off at 1.5 A before the enable fell");
  check(regs_seq_state == SeqRegulate, $sformatf(
        "state %s before the enable fell, SeqRegulate expected", regs_seq_state.name()));

  // Drop the enable and record the starting point of soft stop
  vref_at_stop = longint'(u_dut.u_comp.vref_i);
  u_at_stop = int'(u_dut.u_comp.duty_o.duty);
  vout_at_stop = vout_volts;
  $display("  enable falls in diode emulation: vref %.2f codes, Vout %.3f V, u %0d",
           real'(vref_at_stop) / 256.0, vout_at_stop, u_at_stop);
  path_check_on = 1'b0;
  apb.write(AddrCtrl, 32'h0);
  ctrl_keep = 32'h0;
  wait_state(SeqSoftStop, 20, ok);
  starts_from = regs_master_starts;
  stop_periods = -1;

  // Follow soft stop to its end, counting its master periods here because the expectation FSM
  // does not run in a case started by coupled_start
  fault_state = 1'b0;
  gap_max = 0.0;
  iph_low = 1.0e9;
  limit = cycle + 800 * ClocksPerUs;
  while (regs_seq_state != SeqOff && cycle < limit) begin
    if (regs_seq_state inside {SeqHiccupWait, SeqLatched}) fault_state = 1'b1;
    if (stop_periods < 0 && regs_seq_state != SeqSoftStop)
      stop_periods = regs_master_starts - starts_from;
    gap = real'(u_dut.u_comp.vref_i) / 256.0 * 0.004 - vout_volts;
    if (gap > gap_max) gap_max = gap;
    foreach (iph_amps[k]) if (iph_amps[k] < iph_low) iph_low = iph_amps[k];
    clocks(1);
  end
  if (stop_periods < 0) stop_periods = regs_master_starts - starts_from;
  periods_low  = (vref_at_stop + 3839) / 3840;
  periods_high = (vref_at_stop + 2 * 3840 + 3839) / 3840 + 2;
  $display(
      "  soft stop: %0d master periods (%0d to %0d expected), at most %.3f V below the reference, lowest phase current %.2f A, %.3f V at the end",
      stop_periods, periods_low, periods_high, gap_max, iph_low, vout_volts);
  foreach (fault_events[i])
    $display(
        "  event %0d: %s phase %0d %s in clock %0d",
        i,
        fault_events[i].code.name(),
        fault_events[i].phase,
        fault_events[i].response.name(),
        fault_events[i].at
    );
  check(!fault_state, "soft stop left for a hiccup or a latch");
  check(gap_max < 0.6, $sformatf(
        "Vout %.3f V below the reference, outside the power-good window of 600 mV", gap_max));
  check(regs_seq_state == SeqOff, $sformatf(
        "state %s at the end, SeqOff expected", regs_seq_state.name()));
  check(stop_periods >= periods_low && stop_periods <= periods_high, "soft stop length");
  check(vout_volts < 0.1 * VoutTarget, "Vout above 10% of the target at the end of soft stop");
  check_eq(fault_events.size(), 0, "fault events in soft stop");
  clocks(20);
  check(hs === '0 && ls === '0, "gates on after soft stop");
  case_end();
endtask

// Margin of +30 codes in regulation while phase management holds one phase in diode emulation
// at 1.5 A. The follow flag adds the move at the duty of continuous conduction, which is about
// three times the move that discontinuous conduction needs at this load. The output must settle
// with the ramp as in seq_track_margin, without a transient entry.
task automatic review_margin_in_diode_emulation();
  bit     de_on;
  bit     entered;
  longint limit;
  int     u_before;
  int     u_after;
  real    vout_peak;
  case_begin("review_margin_in_diode_emulation");
  coupled_start(LoadNominal);
  clocks(settle_us * ClocksPerUs);

  // Enter diode emulation at 1.5 A with the settings of diode_emulation_light
  write_light_load_settings();
  commit_and_wait("phase management and diode emulation on");
  fault_events.delete();
  tb_plant_load(1.5, 0.05);
  clocks(1500 * ClocksPerUs);
  diode_emulation_read(de_on);
  check(de_on, "diode emulation off at 1.5 A before the margin step");
  u_before = int'(u_dut.u_comp.duty_o.duty);

  // Step the margin and watch the output for 200 us
  config_now("SEQ_MARGIN", 32'h0000_001E);
  entered = 1'b0;
  vout_peak = 0.0;
  limit = cycle + 200 * ClocksPerUs;
  while (cycle < limit) begin
    if (u_dut.u_transient.ctrl_o.active === 1'b1) entered = 1'b1;
    if (vout_volts > vout_peak) vout_peak = vout_volts;
    clocks(1);
  end
  u_after = int'(u_dut.u_comp.duty_o.duty);
  diode_emulation_read(de_on);
  $display(
      "  margin +30 codes in diode emulation: u %0d to %0d, Vout peak %.4f V, %.4f V after 200 us, transient %0b, diode emulation %0b",
      u_before, u_after, vout_peak, vout_volts, entered, de_on);
  check(!entered, "transient entry on the margin step");
  check(vout_volts > 12.12 - 0.04 && vout_volts < 12.12 + 0.04, "Vout after margining up");
  check_eq(fault_events.size(), 0, "fault events");
  loop_finish();
  case_end();
endtask

// Any channel held in diode emulation by the sequencer
function automatic bit dut_diode_emulation_on();
  return |u_dut.u_seq.diode_emulation_o;
endfunction
