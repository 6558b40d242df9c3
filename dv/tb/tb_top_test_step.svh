// Load steps with the transient response on

// Last clock with the plant Vout outside the 1% band, and the transient entries
longint band_last_out = 0;
bit     band_watch = 1'b0;
longint transient_entries = 0;
logic   transient_q = 1'b0;

always @(posedge clk) begin
  if (band_watch && (vout_volts < VoutTarget * 0.99 || vout_volts > VoutTarget * 1.01))
    band_last_out = cycle;
  if (rst_n && u_dut.u_transient.ctrl_o.active === 1'b1 && transient_q !== 1'b1)
    transient_entries++;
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
  run_case("trn_step_40v_slow_adc");
endtask

`TB_CASE_PROCESS(trn_step_10_50)
`TB_CASE_PROCESS(trn_step_40v_slow_adc)

// One step of the load, measured against the deviation and settling targets
task automatic trn_measure_step(real load, string what);
  longint stepped;
  real deviation;
  real settle_us;
  vout_window();
  band_last_out = cycle;
  band_watch = 1'b1;
  transient_entries = 0;
  tb_plant_load(load, 100.0);
  stepped = cycle;
  clocks(60 * ClocksPerUs);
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
  check(transient_entries > 0, $sformatf("%s: the transient response never entered", what));
endtask

// 10 A to 50 A and back at 100 A/us with the reset thresholds
task automatic trn_step_10_50();
  case_begin("trn_step_10_50");
  loop_start(10.0);
  if (!$test$plusargs("TRN_OFF")) write_config(config_index("TRN_CTRL"), 32'h0960_0001);
  commit_and_wait("transient on");
  clocks(settle_us * ClocksPerUs);
  trn_measure_step(50.0, "10 A to 50 A");
  clocks(100 * ClocksPerUs);
  trn_measure_step(10.0, "50 A to 10 A");
  loop_finish();
  case_end();
endtask

// The same steps at 40 V input, with the Vout converter at its longest latency
task automatic trn_step_40v_slow_adc();
  case_begin("trn_step_40v_slow_adc");
  loop_start(10.0, 40);
  if (!$test$plusargs("TRN_OFF")) write_config(config_index("TRN_CTRL"), 32'h0960_0001);
  commit_and_wait("transient on");
  clocks(settle_us * ClocksPerUs);
  tb_plant_vin(40.0);
  clocks(1000 * ClocksPerUs);
  trn_measure_step(50.0, "10 A to 50 A at 40 V");
  clocks(100 * ClocksPerUs);
  trn_measure_step(10.0, "50 A to 10 A at 40 V");
  loop_finish();
  case_end();
endtask
