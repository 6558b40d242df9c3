// Load steps with the transient response on

// Last clock with the plant Vout outside the 1% band, and the transient entries
longint band_last_out = 0;
bit     band_watch = 1'b0;
longint transient_entries = 0;
longint trn_entries_total = 0;
logic   transient_q = 1'b0;
int     handback_duty = -1;

always @(posedge clk) begin
  if (band_watch && (vout_volts < VoutTarget * 0.99 || vout_volts > VoutTarget * 1.01))
    band_last_out = cycle;
  if (rst_n && u_dut.u_transient.ctrl_o.active === 1'b1 && transient_q !== 1'b1) begin
    transient_entries++;
    trn_entries_total++;
  end
  if (band_watch && u_dut.u_transient.preload_o.valid === 1'b1)
    handback_duty = int'(u_dut.u_transient.preload_o.duty);
  transient_q <= u_dut.u_transient.ctrl_o.active;
end

// Transient state changes and the plant around them, with +TRN_TRACE
bit trn_trace = 1'b0;
logic [1:0] trn_state_q = 2'd0;
initial trn_trace = $test$plusargs("TRN_TRACE");

always @(posedge clk) begin
  if (trn_trace && band_watch) begin
    real itotal;
    itotal = 0.0;
    foreach (iph_amps[k]) itotal += iph_amps[k];
    if (u_dut.u_transient.state_q != trn_state_q || cycle % 48 == 0)
      $display("    trace %0d: state %0d vout %.4f iload %.2f itotal %.2f force_on %b force_off %b duty %0d",
               cycle, u_dut.u_transient.state_q, vout_volts, tb_plant_iload(), itotal,
               u_dut.u_transient.ctrl_o.force_on, u_dut.u_transient.ctrl_o.force_off,
               comp_last_duty);
  end
  trn_state_q <= u_dut.u_transient.state_q;
end

task automatic test_trn_step();
  run_case("trn_step_10_50");
  run_case("trn_step_36v");
  run_case("trn_step_60v");
  run_case("trn_step_40v_slow_adc");
endtask

`TB_CASE_PROCESS(trn_step_10_50)
`TB_CASE_PROCESS(trn_step_36v)
`TB_CASE_PROCESS(trn_step_60v)
`TB_CASE_PROCESS(trn_step_40v_slow_adc)

// Start as the cold-start case of the sequencer does, at a light load, then ramp the load
// slowly to the low load of the steps. The plant's load is a current sink, so a heavy load at
// enable pulls the output below ground before the first pulse and trips the soft start.
localparam real TrnStartLoad = 5.0;
localparam real TrnLowLoad = 10.0;
localparam real TrnHighLoad = 50.0;
localparam real TrnStepSlew = 100.0;
localparam real TrnRampSlew = 0.1;

// Enable, soft start and power good, then the low load
task automatic trn_start(real vin, int vout_latency, real vin_after = 0.0);
  bit ok;
  seq_start(vin, TrnStartLoad, 0.0, 32'h03C0_03C0, 32'h0190_0096, 1'b0);
  u_vout_adc.latency = vout_latency;

  // The valley samples must lead the blanking of the low-side turn-off, or no phase current
  // is clean and the handback duty cannot follow the load
  write_config(config_index("SMP_LEAD"), 32'd12);
  if (!$test$plusargs("TRN_OFF")) write_config(config_index("TRN_CTRL"), 32'h0960_0001);
  commit_and_wait("current sampling lead and transient response");
  apb.write(AddrCtrl, CtrlEn);
  ctrl_keep = CtrlEn;
  path_enable();
  wait_state(SeqRegulate, 2300 * ClocksPerUs, ok);
  if (!ok) return;
  wait_pgood(3000, ok);
  if (!ok) return;
  $display("  power good at %.0f A and %.1f V input, Vout %.4f V", TrnStartLoad, vin, vout_volts);
  clocks(200 * ClocksPerUs);
  if (vin_after > 0.0) begin
    tb_plant_vin(vin_after);
    $display("  source moved to %.1f V", vin_after);
    clocks(500 * ClocksPerUs);
  end
  tb_plant_load(TrnLowLoad, TrnRampSlew);
  clocks(longint'((TrnLowLoad - TrnStartLoad) / TrnRampSlew) * ClocksPerUs);
  clocks(400 * ClocksPerUs);
  $display("  settled at %.0f A: Vout %.4f V, common duty %0d, %0d fault events", TrnLowLoad,
           vout_volts, comp_last_duty, fault_events.size());
  check(pgood === 1'b1, "power good lost before the steps");
  check(vout_volts > VoutTarget * 0.99 && vout_volts < VoutTarget * 1.01, $sformatf(
        "Vout %.4f V outside 1%% before the steps", vout_volts));
endtask

// One step of the load, measured against the deviation and settling targets
task automatic trn_measure_step(real load, string what);
  longint stepped;
  real deviation;
  real settle_us;
  int duty_before;
  duty_before = comp_last_duty;
  handback_duty = -1;
  vout_window();
  band_last_out = cycle;
  band_watch = 1'b1;
  transient_entries = 0;
  tb_plant_load(load, TrnStepSlew);
  stepped = cycle;
  clocks(30 * ClocksPerUs);
  $display("  %s: handback duty %0d, common duty %0d before and %0d 30 us after the step", what,
           handback_duty, duty_before, comp_last_duty);
  clocks(30 * ClocksPerUs);
  band_watch = 1'b0;
  vout_watch = 1'b0;
  deviation = (vout_max - VoutTarget > VoutTarget - vout_min) ? vout_max - VoutTarget :
      VoutTarget - vout_min;
  settle_us = real'(band_last_out - stepped) / real'(ClocksPerUs);
  $display("  %s: Vout %.4f to %.4f V, deviation %.1f mV (limit 360), within 1%% after %.1f us (limit 30), %0d transient entries",
           what, vout_min, vout_max, 1000.0 * deviation, settle_us, transient_entries);
  check(deviation <= 0.360, $sformatf("%s: deviation %.1f mV above 360 mV", what,
                                      1000.0 * deviation));
  check(settle_us <= 30.0, $sformatf("%s: %.1f us to settle within 1%%", what, settle_us));
  if (!$test$plusargs("TRN_OFF"))
    check_eq(transient_entries, 1, $sformatf("%s: transient entries", what));
endtask

// Step up and release at one input voltage
task automatic trn_steps(real vin, int vout_latency, real vin_after = 0.0);
  real    volts;
  longint entries_before;
  volts = (vin_after > 0.0) ? vin_after : vin;
  trn_start(vin, vout_latency, vin_after);
  entries_before = trn_entries_total;
  trn_measure_step(TrnHighLoad, $sformatf("10 A to 50 A at %.0f V", volts));
  clocks(100 * ClocksPerUs);
  trn_measure_step(TrnLowLoad, $sformatf("50 A to 10 A at %.0f V", volts));

  // No handback may be followed by a second entry
  clocks(100 * ClocksPerUs);
  $display("  %0d transient entries for the step and the release",
           trn_entries_total - entries_before);
  if (!$test$plusargs("TRN_OFF"))
    check_eq(trn_entries_total - entries_before, 2, "transient entries from the step on");
  foreach (fault_events[i])
    $display("  event %0d: %s phase %0d %s in clock %0d", i, fault_events[i].code.name(),
             fault_events[i].phase, fault_events[i].response.name(), fault_events[i].at);
  check_eq(fault_events.size(), 0, "fault events");
  loop_finish();
endtask

// 10 A to 50 A and back at 100 A/us at the nominal input, with the reset thresholds
task automatic trn_step_10_50();
  case_begin("trn_step_10_50");
  trn_steps(48.0, 20);
  case_end();
endtask

// The same steps at the bottom of the input range
task automatic trn_step_36v();
  case_begin("trn_step_36v");
  trn_steps(36.0, 20);
  case_end();
endtask

// The same steps at the top of the input range
task automatic trn_step_60v();
  case_begin("trn_step_60v");
  trn_steps(60.0, 20);
  case_end();
endtask

// The same steps after the source moves to 40 V, with the Vout converter at its longest latency
task automatic trn_step_40v_slow_adc();
  case_begin("trn_step_40v_slow_adc");
  trn_steps(48.0, 40, 40.0);
  case_end();
endtask
