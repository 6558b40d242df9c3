// Coupled-phase tests: offset optimizer after a shed

import tb_top_phase_pkg::*;

import "DPI-C" function void tb_plant_series(
  input int  phase,
  input real ohms
);

bind qd_offset tb_top_obs_offset u_obs_offset (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cfg_i       (cfg_i),
    .cfg_sample_i(cfg_sample_i),
    .cfg_dpwm_i  (cfg_dpwm_i),
    .timebase_i  (timebase_i),
    .timing_i    (timing_i),
    .active_i    (active_i),
    .cluster_i   (cluster_i),
    .load_i      (load_i),
    .pause_i     (pause_i),
    .slope_load_i(slope_load_i),
    .store_i     (store_i),
    .store_o     (store_o),
    .offset_o    (offset_o),
    .slope_o     (slope_o),
    .ready_o     (ready_o)
);

bind qd_matrix tb_top_obs_matrix u_obs_matrix (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cfg_i      (cfg_i),
    .active_i   (active_i),
    .pause_i    (pause_i),
    .load_i     (load_i),
    .reload_i   (reload_i),
    .store_o    (store_o),
    .store_i    (store_i),
    .ready_o    (ready_o),
    .current_i  (current_i),
    .codes_i    (codes_i),
    .trim_o     (trim_o),
    .late_o     (late_o),
    .integ_i    (integ),
    .row_write_i(row_write),
    .row_phase_i(row_done_phase),
    .row_mask_i (row_write_mask)
);

localparam int RipplePeriodClocks = 1200;
localparam int RippleTargetPeriods = 300;

// Peak-to-peak total inductor current of every 1,200-clock window
bit ripple_watch = 1'b0;
real ripple_low;
real ripple_high;
int ripple_clock;
real ripple_periods[$];
bit ripple_at_bank[$];
int bank_offsets[6];

always @(posedge clk) begin
  if (ripple_watch) begin
    real total;
    total = 0.0;
    foreach (iph_amps[k]) total += iph_amps[k];
    if (ripple_clock == 0 || total < ripple_low) ripple_low = total;
    if (ripple_clock == 0 || total > ripple_high) ripple_high = total;
    ripple_clock++;
    if (ripple_clock == RipplePeriodClocks) begin
      bit at_bank;
      at_bank = 1'b1;
      foreach (bank_offsets[k])
      if (offset_active[k] && int'(offset_seen[k]) != bank_offsets[k]) at_bank = 1'b0;
      ripple_periods.push_back(ripple_high - ripple_low);
      ripple_at_bank.push_back(at_bank);
      ripple_clock = 0;
    end
  end
end

function automatic void ripple_start();
  ripple_periods.delete();
  ripple_at_bank.delete();
  ripple_clock = 0;
  ripple_watch = 1'b1;
endfunction

// Mean of the window ripples first to last, counted from 1
function automatic real ripple_mean(int first, int last);
  real total;
  total = 0.0;
  for (int i = first - 1; i < last; i++) total += ripple_periods[i];
  return total / real'(last - first + 1);
endfunction

// Mean ripple of the first periods run entirely at the bank offsets, skipping the first one
function automatic real ripple_bank_mean(int count);
  real total;
  int  taken;
  total = 0.0;
  taken = 0;
  for (int i = 1; i < ripple_periods.size() && taken < count; i++) begin
    if (ripple_at_bank[i-1] && ripple_at_bank[i]) begin
      total += ripple_periods[i];
      taken++;
    end
  end
  return taken > 0 ? total / real'(taken) : 0.0;
endfunction

// Start the loop with the valley samples ahead of the blanking of the low-side turn-off, which
// opens 4 + 6 clocks before the turn-on here, so that the phase currents are clean
task automatic coupled_start(real load);
  loop_start(load, 20, 1'b0);
  write_config(config_index("SMP_LEAD"), 32'd12);
  commit_and_wait("current sampling lead");
endtask

// Write one bank of the offset store through STORE_ADDR and STORE_DATA, slopes 0
task automatic offset_bank_write(int bank, int offsets[6]);
  apb.write(AddrStoreAddr, 32'h8000 | 32'(bank * 6));
  for (int k = 0; k < 6; k++) apb.write(AddrStoreData, 32'(offsets[k] & 16'hFFFF));
endtask

// Evenly spaced offsets over the phases of a mask, lowest phase at 0
function automatic void even_offsets(int mask, output int offsets[6]);
  int count;
  int index;
  count = $countones(mask);
  index = 0;
  for (int k = 0; k < 6; k++) begin
    offsets[k] = 0;
    if ((mask >> k & 1) == 0) continue;
    offsets[k] = (index * 65536 + count / 2) / count;
    index++;
  end
endfunction

// Append one line of figures for the brute-force comparison
function automatic void ripple_result(string name, int mask, real vin, real duty, real even,
                                      real at_target, real at_end, int offsets[6]);
  string path;
  int    file;
  if (!$value$plusargs("RIPPLE_OUT=%s", path)) path = "build/tb/ripple_results.txt";
  file = $fopen(path, "a");
  if (file == 0) begin
    error($sformatf("cannot write %s", path));
    return;
  end
  $fdisplay(file, "%s 0x%02h %.3f %.6f %.5f %.5f %.5f %0d %0d %0d %0d %0d %0d", name, mask, vin,
            duty, even, at_target, at_end, offsets[0], offsets[1], offsets[2], offsets[3],
            offsets[4], offsets[5]);
  $fclose(file);
endfunction

// Optimizer on at its reset settings, with or without write-back
localparam logic [31:0] OffsetCtrlOn = 32'h0402_0001;
localparam logic [31:0] OffsetCtrlWriteback = 32'h0402_0003;
localparam logic [31:0] DitherOn = 32'h0001_1030;

// Shed from six phases to a mask with the optimizer on, and follow the ripple for 400 periods
task automatic shed_ripple(string name, int mask, real vin, real load, bit dither = 1'b0);
  int     offsets   [6];
  real    six;
  real    even;
  real    at_target;
  real    at_end;
  real    duty;
  longint changes;
  case_begin(name);
  coupled_start(load);
  check(offset_observers == 1, $sformatf("offset observers bound: %0d", offset_observers));
  if (vin != 48.0) tb_plant_vin(vin);
  if (dither) begin
    write_config(config_index("PWM_DITHER"), DitherOn);
    commit_and_wait("dither on");
  end

  // Even banks for six phases and for the shed set, then the optimizer on
  even_offsets(63, offsets);
  offset_bank_write(63, offsets);
  even_offsets(mask, offsets);
  offset_bank_write(mask, offsets);
  bank_offsets = offsets;
  write_config(config_index("OFS_CTRL"), OffsetCtrlOn);
  commit_and_wait("offset optimizer on");
  clocks(settle_us * ClocksPerUs);

  // Six phases for the record
  ripple_start();
  clocks(20 * RipplePeriodClocks + 10);
  six = ripple_mean(11, 20);

  // Shed
  write_config(config_index("PWM_MODE"), 32'(mask) << 8);
  commit_and_wait("shed");
  changes = offset_changes;
  ripple_start();
  clocks((RippleTargetPeriods - 10) * RipplePeriodClocks);
  u_gates.on_sum   = 0;
  u_gates.on_count = 0;
  clocks(10 * RipplePeriodClocks + 10);
  duty = (u_gates.on_count > 0) ?
      real'(u_gates.on_sum) / real'(u_gates.on_count) / real'(16 * RipplePeriodClocks) : 0.0;
  at_target = ripple_mean(RippleTargetPeriods - 9, RippleTargetPeriods);
  foreach (offsets[k]) offsets[k] = int'(offset_seen[k]);
  $display("  offsets after %0d periods: %0d, %0d, %0d, %0d, %0d, %0d (active %b)",
           RippleTargetPeriods, offset_seen[0], offset_seen[1], offset_seen[2], offset_seen[3],
           offset_seen[4], offset_seen[5], offset_active);
  clocks(100 * RipplePeriodClocks);
  ripple_watch = 1'b0;
  even = ripple_bank_mean(5);
  check(even > 0.0, "no period ran at the bank offsets after the shed");
  at_end = ripple_mean(RippleTargetPeriods + 91, RippleTargetPeriods + 100);
  $display("  ripple %.3f A at six phases, %.3f A after the shed at the bank offsets", six, even);
  $display("  ripple %.3f A at period %0d, %.3f A at period %0d, mean duty %.4f, Vin %.1f V",
           at_target, RippleTargetPeriods, at_end, RippleTargetPeriods + 100, duty, vin);
  check(offset_active == phase_mask_t'(mask), $sformatf(
        "active mask %b after the shed", offset_active));
  check(offset_changes > changes, "offsets never changed after the shed");
  $display("  qd_offset against its model: %0d clocks compared, %0d with a difference",
           offset_compared, offset_errors);
  check(offset_compared > 0, "offset model compared nothing");
  check_eq(offset_errors, 0, "clocks where qd_offset differs from its model");
  check(duty > 0.0, "no high-side pulse measured");
  ripple_result(name, mask, vin, duty, even, at_target, at_end, offsets);
  loop_finish();
  case_end();
endtask

task automatic test_ripple();
  run_case("shed_to_four_ripple");
  run_case("shed_to_four_ripple_dither");
  run_case("shed_to_five_ripple");
  run_case("shed_to_five_ripple_dither");
  run_case("shed_to_three_ripple");
  run_case("shed_to_four_ripple_40v");
  run_case("shed_to_four_ripple_40v_dither");
  run_case("offset_mask_revert");
  run_case("offset_step_current");
endtask

`TB_CASE_PROCESS(shed_to_four_ripple)
`TB_CASE_PROCESS(shed_to_four_ripple_dither)
`TB_CASE_PROCESS(shed_to_five_ripple)
`TB_CASE_PROCESS(shed_to_five_ripple_dither)
`TB_CASE_PROCESS(shed_to_three_ripple)
`TB_CASE_PROCESS(shed_to_four_ripple_40v)
`TB_CASE_PROCESS(shed_to_four_ripple_40v_dither)
`TB_CASE_PROCESS(offset_mask_revert)
`TB_CASE_PROCESS(offset_step_current)

task automatic shed_to_four_ripple();
  shed_ripple("shed_to_four_ripple", 8'h0F, 48.0, 24.0);
endtask

task automatic shed_to_five_ripple();
  shed_ripple("shed_to_five_ripple", 8'h1F, 48.0, 24.0);
endtask

task automatic shed_to_three_ripple();
  shed_ripple("shed_to_three_ripple", 8'h07, 48.0, 24.0);
endtask

// A second duty: 12 V from 40 V
task automatic shed_to_four_ripple_40v();
  shed_ripple("shed_to_four_ripple_40v", 8'h0F, 40.0, 24.0);
endtask

// The same cases with spread-spectrum dither
task automatic shed_to_four_ripple_dither();
  shed_ripple("shed_to_four_ripple_dither", 8'h0F, 48.0, 24.0, 1'b1);
endtask

task automatic shed_to_five_ripple_dither();
  shed_ripple("shed_to_five_ripple_dither", 8'h1F, 48.0, 24.0, 1'b1);
endtask

task automatic shed_to_four_ripple_40v_dither();
  shed_ripple("shed_to_four_ripple_40v_dither", 8'h0F, 40.0, 24.0, 1'b1);
endtask

// Wait for a clock in which the active mask of the optimizer differs from a mask
task automatic wait_offset_mask(int mask, int limit, output bit seen);
  seen = 1'b0;
  for (int i = 0; i < limit && !seen; i++) begin
    clocks(1);
    if (offset_active != phase_mask_t'(mask)) seen = 1'b1;
  end
endtask

// Add every phase back while a candidate is measured, then shed to the same mask again
task automatic offset_mask_revert();
  int offsets[6];
  int kept[6];
  int trial[6];
  bit in_trial;
  bit seen;
  bit trial_differs;
  case_begin("offset_mask_revert");
  coupled_start(24.0);
  even_offsets(63, offsets);
  offset_bank_write(63, offsets);
  even_offsets(8'h0F, offsets);
  offset_bank_write(8'h0F, offsets);
  write_config(config_index("OFS_CTRL"), OffsetCtrlWriteback);
  commit_and_wait("offset optimizer on with write-back");
  clocks(settle_us * ClocksPerUs);

  // Shed and let the descent accept some steps
  write_config(config_index("PWM_MODE"), 32'h0F << 8);
  commit_and_wait("shed");
  clocks(60 * RipplePeriodClocks);

  // Wait for a candidate to start its measurement, then add the phases back
  in_trial = 1'b1;
  for (int i = 0; i < 40 * RipplePeriodClocks && in_trial; i++) begin
    clocks(1);
    in_trial = offset_trial;
  end
  for (int i = 0; i < 40 * RipplePeriodClocks && !in_trial; i++) begin
    clocks(1);
    in_trial = offset_trial;
  end
  check(in_trial, "no candidate measured after the shed");

  // Note the model's accepted offsets and trial flag up to the clock of the mask change
  write_config(config_index("PWM_MODE"), 32'h3F << 8);
  seen = 1'b0;
  fork
    commit_and_wait("all phases back");
    begin
      for (int i = 0; i < 8 * RipplePeriodClocks && !seen; i++) begin
        foreach (kept[k]) kept[k] = offset_accepted[k];
        foreach (trial[k]) trial[k] = int'(offset_seen[k]);
        in_trial = offset_trial;
        clocks(1);
        if (offset_active != phase_mask_t'(8'h0F)) seen = 1'b1;
      end
    end
  join
  $display("  mask change with %s; accepted %0d, %0d, %0d, %0d, offsets in use %0d, %0d, %0d, %0d",
           in_trial ? "a candidate in measurement" : "no candidate in measurement", kept[0],
           kept[1], kept[2], kept[3], trial[0], trial[1], trial[2], trial[3]);
  check(seen, "the mask never changed");
  check(in_trial, "no candidate in measurement at the mask change");
  clocks(20 * RipplePeriodClocks);

  // Shed again: the loaded bank must hold the accepted offsets
  write_config(config_index("PWM_MODE"), 32'h0F << 8);
  commit_and_wait("shed again");
  wait_offset_mask(8'h3F, 4 * RipplePeriodClocks, seen);
  clocks(3 * RipplePeriodClocks);
  trial_differs = 1'b0;
  for (int k = 0; k < 4; k++) begin
    check_eq(int'(offset_seen[k]), kept[k], $sformatf("phase %0d offset after the second shed", k));
    if (trial[k] != kept[k]) trial_differs = 1'b1;
  end
  $display(
      "  offsets after the second shed: %0d, %0d, %0d, %0d (%s the offsets in use at the change)",
      offset_seen[0], offset_seen[1], offset_seen[2], offset_seen[3],
      trial_differs ? "unlike" : "equal to");
  $display("  qd_offset against its model: %0d clocks compared, %0d with a difference",
           offset_compared, offset_errors);
  check(offset_compared > 0, "offset model compared nothing");
  check_eq(offset_errors, 0, "clocks where qd_offset differs from its model");
  loop_finish();
  case_end();
endtask

// Largest change of a phase's mean current over the ten periods after a 1/64-period step
localparam int OffsetStepWords = 1024;
localparam int OffsetStepPhase = 2;
localparam int StepWatchPeriods = 10;

task automatic offset_step_current();
  int offsets[6];
  real settled[6];
  real period_mean[6];
  real worst;
  int worst_phase;
  case_begin("offset_step_current");
  coupled_start(24.0);
  even_offsets(63, offsets);
  offset_bank_write(63, offsets);

  // Long settle and measure hold the loaded bank as the target for about 130 periods
  write_config(config_index("OFS_CTRL"), 32'h043F_3F01);
  commit_and_wait("offset optimizer on, long trials");
  clocks(settle_us * ClocksPerUs);

  // Mean phase currents before the step
  foreach (settled[k]) settled[k] = 0.0;
  for (int n = 0; n < StepWatchPeriods * RipplePeriodClocks; n++) begin
    clocks(1);
    foreach (settled[k]) settled[k] += iph_amps[k] / real'(StepWatchPeriods * RipplePeriodClocks);
  end

  // Step one phase by 1/64 period through a reload of the bank
  offsets[OffsetStepPhase] += OffsetStepWords;
  offset_bank_write(63, offsets);
  write_config(config_index("OFS_CTRL"), 32'h043F_3F00);
  commit_and_wait("offset optimizer off");
  write_config(config_index("OFS_CTRL"), 32'h043F_3F01);
  commit_and_wait("offset optimizer on with the stepped bank");
  for (int i = 0; i < 4 * RipplePeriodClocks; i++) begin
    if (int'(offset_seen[OffsetStepPhase]) == offsets[OffsetStepPhase]) break;
    clocks(1);
  end
  check_eq(int'(offset_seen[OffsetStepPhase]), offsets[OffsetStepPhase], "stepped offset in use");

  // Mean of every phase over each of the ten periods after the step
  worst = 0.0;
  worst_phase = 0;
  for (int p = 0; p < StepWatchPeriods; p++) begin
    foreach (period_mean[k]) period_mean[k] = 0.0;
    for (int n = 0; n < RipplePeriodClocks; n++) begin
      clocks(1);
      foreach (period_mean[k]) period_mean[k] += iph_amps[k] / real'(RipplePeriodClocks);
    end
    foreach (period_mean[k]) begin
      real change;
      change = period_mean[k] - settled[k];
      if (change < 0.0) change = -change;
      if (change > worst) begin
        worst = change;
        worst_phase = k;
      end
    end
  end
  $display(
      "  largest change of a phase mean current over %0d periods after a %0d-word step of phase %0d: %.3f A (phase %0d)",
      StepWatchPeriods, OffsetStepWords, OffsetStepPhase, worst, worst_phase);
  check(worst > 0.0, "no phase current measured");
  check_eq(offset_errors, 0, "clocks where qd_offset differs from its model");
  loop_finish();
  case_end();
endtask

// Balancing of the natural imbalance of the plant at 45 A with the committed design bank
localparam int BalanceGain = 1024;
localparam int BalanceShift = 8;

// Balancing control word, gain from +BALANCE_GAIN=n when given
function automatic logic [31:0] balance_ctrl();
  int gain;
  if (!$value$plusargs("BALANCE_GAIN=%d", gain)) gain = BalanceGain;
  return 32'(gain) << 16 | 32'(BalanceShift) << 4 | 32'h1;
endfunction

// Settled trims against the floating-point integration of the same rows, in duty LSB
localparam real SettledTrimLimit = 2.0;

// Cycle-by-cycle current limit at the reset threshold of ocp_thr_o
localparam real CycleLimitAmps = 18.0;

// Largest distance of a phase's mean current from the mean of the phases, over a window, and the
// highest phase current in it
task automatic phase_imbalance(longint length, string what, output real worst, output real peak);
  real mean;
  real phase_mean[6];
  vout_window();
  clocks(length);
  vout_watch = 1'b0;
  mean = 0.0;
  foreach (phase_mean[k]) begin
    phase_mean[k] = iph_sum[k] / real'(vout_count);
    mean += phase_mean[k] / 6.0;
  end
  worst = 0.0;
  foreach (phase_mean[k]) begin
    real deviation;
    deviation = phase_mean[k] - mean;
    if (deviation < 0.0) deviation = -deviation;
    if (deviation > worst) worst = deviation;
  end
  peak = 0.0;
  foreach (iph_peak[k]) if (iph_peak[k] > peak) peak = iph_peak[k];
  $display(
      "  %s: phase currents %.3f, %.3f, %.3f, %.3f, %.3f, %.3f A, largest distance from the mean %.3f A",
      what, phase_mean[0], phase_mean[1], phase_mean[2], phase_mean[3], phase_mean[4],
      phase_mean[5], worst);
  $display("  %s: highest phase currents %.2f, %.2f, %.2f, %.2f, %.2f, %.2f A", what, iph_peak[0],
           iph_peak[1], iph_peak[2], iph_peak[3], iph_peak[4], iph_peak[5]);
endtask

// Start and print the sampled currents beside the plant's: the window means that qd_matrix
// balances and the midpoints of valley and peak
function automatic void sampled_start();
  foreach (matrix_mean_count[k]) begin
    matrix_window_mean_sum[k] = 0.0;
    matrix_midpoint_sum[k] = 0.0;
    matrix_mean_count[k] = 0;
  end
  matrix_mean_watch = 1'b1;
endfunction

function automatic void sampled_print(string what);
  real window_amps  [6];
  real midpoint_amps[6];
  matrix_mean_watch = 1'b0;
  foreach (window_amps[k]) begin
    window_amps[k]   = 0.0;
    midpoint_amps[k] = 0.0;
    if (matrix_mean_count[k] == 0) continue;
    window_amps[k]   = (matrix_window_mean_sum[k] / real'(matrix_mean_count[k]) - 512.0) * 0.0625;
    midpoint_amps[k] = (matrix_midpoint_sum[k] / real'(matrix_mean_count[k]) - 512.0) * 0.0625;
  end
  $display("  %s: window means %.3f, %.3f, %.3f, %.3f, %.3f, %.3f A", what, window_amps[0],
           window_amps[1], window_amps[2], window_amps[3], window_amps[4], window_amps[5]);
  $display("  %s: valley and peak midpoints %.3f, %.3f, %.3f, %.3f, %.3f, %.3f A", what,
           midpoint_amps[0], midpoint_amps[1], midpoint_amps[2], midpoint_amps[3],
           midpoint_amps[4], midpoint_amps[5]);
endfunction

task automatic matrix_bank_write(int bank);
  logic [31:0] words[MatrixWords];
  string path;
  if (!$value$plusargs("MATRIX_BANKS=%s", path)) path = "dv/scripts/gen/matrix_banks.hex";
  foreach (words[i]) words[i] = 'x;
  $readmemh(path, words);
  check(!$isunknown(words[18*bank]) && !$isunknown(words[18*bank+17]), $sformatf(
        "matrix bank %0d not read from %s", bank, path));
  apb.write(AddrStoreAddr, 32'(18 * bank));
  for (int i = 0; i < 18; i++) apb.write(AddrStoreData, words[18*bank+i]);
endtask

// Start the step checks and the floating-point integration from the integrators in use
function automatic void float_start();
  matrix_steps = 0;
  matrix_step_worst = 0.0;
  matrix_outside = 0;
  matrix_excess = 0.0;
  matrix_sum_outside = 0;
  matrix_sum_worst = 0;
  foreach (matrix_drift[k]) matrix_drift[k] = 0.0;
  foreach (matrix_float_trim[k]) matrix_float_trim[k] = matrix_integ[k];
  foreach (matrix_trim_low[k]) begin
    matrix_trim_low[k]  = int'(matrix_trim[k]);
    matrix_trim_high[k] = int'(matrix_trim[k]);
  end
  matrix_float_rows = 0;
  matrix_float_skipped = 0;
  matrix_float_worst = 0.0;
  matrix_float_watch = 1'b1;
endfunction

// Stop the integration and compare the settled trims, each taken from the mean of its own set
function automatic real float_end();
  real distance;
  real fixed_mean;
  real float_mean;
  int  moved;
  matrix_float_watch = 1'b0;
  fixed_mean = 0.0;
  float_mean = 0.0;
  moved = 0;
  foreach (matrix_trim[k]) begin
    fixed_mean += real'(matrix_trim[k]) / 6.0;
    float_mean += matrix_float_trim[k] / 6.0;
    if (matrix_trim_high[k] - matrix_trim_low[k] > moved)
      moved = matrix_trim_high[k] - matrix_trim_low[k];
  end
  distance = 0.0;
  foreach (matrix_trim[k]) begin
    real difference;
    difference = (real'(matrix_trim[k]) - fixed_mean) - (matrix_float_trim[k] - float_mean);
    if (difference < 0.0) difference = -difference;
    if (difference > distance) distance = difference;
  end
  $display("  settled trims %0d, %0d, %0d, %0d, %0d, %0d duty LSB", matrix_trim[0], matrix_trim[1],
           matrix_trim[2], matrix_trim[3], matrix_trim[4], matrix_trim[5]);
  $display(
      "  trim ranges over the window: %0d..%0d, %0d..%0d, %0d..%0d, %0d..%0d, %0d..%0d, %0d..%0d duty LSB, largest move %0d LSB",
      matrix_trim_low[0], matrix_trim_high[0], matrix_trim_low[1], matrix_trim_high[1],
      matrix_trim_low[2], matrix_trim_high[2], matrix_trim_low[3], matrix_trim_high[3],
      matrix_trim_low[4], matrix_trim_high[4], matrix_trim_low[5], matrix_trim_high[5], moved);
  $display(
      "  floating-point trims %.2f, %.2f, %.2f, %.2f, %.2f, %.2f duty LSB after %0d rows (%0d not mirrored)",
      matrix_float_trim[0], matrix_float_trim[1], matrix_float_trim[2], matrix_float_trim[3],
      matrix_float_trim[4], matrix_float_trim[5], matrix_float_rows, matrix_float_skipped);
  $display(
      "  settled trims from the floating-point integration: %.2f LSB at the end, %.2f LSB at the worst row",
      distance, matrix_float_worst);
  $display(
      "  %0d trim steps against the floating-point rows: largest difference %.2f LSB, %0d outside the rounding bound",
      matrix_steps, matrix_step_worst, matrix_outside);
  return distance;
endfunction

task automatic balance_natural();
  real imbalance_off;
  real imbalance_on;
  real distance;
  real peak_off;
  real peak_on;
  case_begin("balance_natural");
  coupled_start(LoadNominal);
  check(matrix_observers == 1, $sformatf("matrix observers bound: %0d", matrix_observers));
  clocks(settle_us * ClocksPerUs);
  sampled_start();
  phase_imbalance(200 * ClocksPerUs, "balancing off", imbalance_off, peak_off);
  sampled_print("balancing off");

  // Design bank of six phases, then balancing on; the commit reloads the bank
  matrix_bank_write(63);
  write_config(config_index("MTX_CTRL"), balance_ctrl());
  commit_and_wait("balancing on");
  clocks(800 * ClocksPerUs);
  float_start();
  sampled_start();
  phase_imbalance(400 * ClocksPerUs, "balancing on", imbalance_on, peak_on);
  distance = float_end();
  sampled_print("balancing on");
  $display(
      "  %0d trim steps against the floating-point rows: largest difference %.2f LSB, summed %.1f, %.1f, %.1f, %.1f, %.1f, %.1f LSB",
      matrix_steps, matrix_step_worst, matrix_drift[0], matrix_drift[1], matrix_drift[2],
      matrix_drift[3], matrix_drift[4], matrix_drift[5]);
  $display(
      "  %0d steps outside the rounding bound (largest excess %.2f LSB), %0d sums of the set outside their range, largest sum %0d LSB",
      matrix_outside, matrix_excess, matrix_sum_outside, matrix_sum_worst);
  $display(
      "  matrix ports: %0d loads, %0d reloads, %0d reads, %0d answers (%0d nonzero), ready in %0d, paused in %0d, enabled in %0d clocks, %0d clean samples",
      matrix_loads, matrix_reloads, matrix_reads, matrix_answers, matrix_nonzero,
      matrix_ready_clocks, matrix_pause_clocks, matrix_enable_clocks, matrix_clean);
  check(matrix_steps > 0, "no trim step compared");
  check(imbalance_on <= 0.125, $sformatf(
        "phase currents %.3f A from their mean with balancing on (limit 0.125 A)", imbalance_on));
  check(peak_on < CycleLimitAmps, $sformatf(
        "highest phase current %.2f A with balancing on (cycle-by-cycle limit %.1f A)",
        peak_on,
        CycleLimitAmps
        ));
  check(matrix_float_rows > 0, "no row integrated in floating point");
  check_eq(matrix_float_skipped, 0, "written rows outside the active set or while disabled");
  check(distance <= SettledTrimLimit, $sformatf(
        "settled trims %.2f LSB from the floating-point integration (limit %.1f LSB)",
        distance,
        SettledTrimLimit
        ));
  check(matrix_outside == 0, $sformatf(
        "%0d trim steps outside the rounding bound of the floating-point row, by up to %.2f LSB",
        matrix_outside,
        matrix_excess
        ));
  check(matrix_sum_outside == 0, $sformatf(
        "%0d rows left the trims of their set off the zero-sum range", matrix_sum_outside));
  check_eq(matrix_late, 0, "late matrix rows");
  loop_finish();
  case_end();
endtask

// Programmed imbalance: series resistance added to two phase paths, as a poor solder joint or a
// narrow trace would add on a board
localparam real SeriesPhase2Ohms = 0.75e-3;
localparam real SeriesPhase5Ohms = 1.5e-3;
localparam real ImbalanceLeast = 0.5;
localparam real BalanceLimit = 0.125;

task automatic balance_programmed();
  real imbalance_off;
  real imbalance_on;
  real distance;
  real peak_off;
  real peak_on;
  case_begin("balance_programmed");
  coupled_start(LoadNominal);
  check(matrix_observers == 1, $sformatf("matrix observers bound: %0d", matrix_observers));

  // Program the imbalance and measure it with balancing off
  tb_plant_series(2, SeriesPhase2Ohms);
  tb_plant_series(5, SeriesPhase5Ohms);
  $display("  added series resistance: phase 2 %.2f mOhm, phase 5 %.2f mOhm",
           SeriesPhase2Ohms * 1e3, SeriesPhase5Ohms * 1e3);
  clocks(settle_us * ClocksPerUs);
  phase_imbalance(200 * ClocksPerUs, "balancing off", imbalance_off, peak_off);

  // Design bank of six phases, then balancing on
  matrix_bank_write(63);
  write_config(config_index("MTX_CTRL"), balance_ctrl());
  commit_and_wait("balancing on");
  for (int i = 0; i < 4; i++) begin
    clocks(200 * ClocksPerUs);
    $display("  %0d us balancing: trims %0d, %0d, %0d, %0d, %0d, %0d duty LSB", 200 * (i + 1),
             matrix_trim[0], matrix_trim[1], matrix_trim[2], matrix_trim[3], matrix_trim[4],
             matrix_trim[5]);
  end

  // Steady state, with the floating-point integration started from the integrators in use
  float_start();
  phase_imbalance(400 * ClocksPerUs, "balancing on", imbalance_on, peak_on);
  distance = float_end();

  check(imbalance_off >= ImbalanceLeast, $sformatf(
        "programmed imbalance %.3f A from the mean with balancing off (at least %.3f A)",
        imbalance_off,
        ImbalanceLeast
        ));
  check(imbalance_on <= BalanceLimit, $sformatf(
        "phase currents %.3f A from their mean with balancing on (limit %.3f A)",
        imbalance_on,
        BalanceLimit
        ));
  check(peak_on < CycleLimitAmps, $sformatf(
        "highest phase current %.2f A with balancing on (cycle-by-cycle limit %.1f A)",
        peak_on,
        CycleLimitAmps
        ));
  check(matrix_float_rows > 0, "no row integrated in floating point");
  check_eq(matrix_float_skipped, 0, "written rows outside the active set or while disabled");
  check(distance <= SettledTrimLimit, $sformatf(
        "settled trims %.2f LSB from the floating-point integration (limit %.1f LSB)",
        distance,
        SettledTrimLimit
        ));
  check(matrix_outside == 0, $sformatf(
        "%0d trim steps outside the rounding bound of the floating-point row, by up to %.2f LSB",
        matrix_outside,
        matrix_excess
        ));
  check(matrix_sum_outside == 0, $sformatf(
        "%0d rows left the trims of their set off the zero-sum range", matrix_sum_outside));
  check_eq(matrix_late, 0, "late matrix rows");
  loop_finish();
  case_end();
endtask

// Trim gain at the plant: one trim forced in closed loop at 45 A with balancing off
localparam int TrimGainPhase = 2;
localparam int TrimGainStep = 24;
localparam int TrimGainWindowUs = 50;
localparam int TrimGainWindows = 60;

// Steady current per trim LSB from the plant: 48 V / 65,536 over the winding of phase 2 and the
// switches weighted by the 25% duty, with a tolerance for the heating of the winding and the
// part of the step still to come after 3 ms
localparam real TrimGainPathOhms = 0.95e-3 + 0.25 * 4.0e-3 + 0.75 * 1.8e-3;
localparam real TrimGainExpected = 48.0 / 65536.0 / TrimGainPathOhms;
localparam real TrimGainTolerance = 0.1;

// Mean of every phase current over a window
task automatic phase_means(longint length, output real means[6]);
  foreach (means[k]) means[k] = 0.0;
  for (longint n = 0; n < length; n++) begin
    clocks(1);
    foreach (means[k]) means[k] += iph_amps[k] / real'(length);
  end
endtask

task automatic balance_trim_gain();
  real    start_mean[6];
  real    step_mean[6];
  real    change;
  real    differential;
  real    gain;
  real    final_change;
  trim_t  [5:0] forced;
  case_begin("balance_trim_gain");
  coupled_start(LoadNominal);
  clocks(settle_us * ClocksPerUs);
  phase_means(100 * ClocksPerUs, start_mean);
  $display("  before the step: phase currents %.3f, %.3f, %.3f, %.3f, %.3f, %.3f A", start_mean[0],
           start_mean[1], start_mean[2], start_mean[3], start_mean[4], start_mean[5]);

  // Force one trim; the voltage loop takes out the common part, so the phase sees five sixths
  forced = '0;
  forced[TrimGainPhase] = trim_t'(TrimGainStep);
  force u_dut.trim = forced;
  differential = real'(TrimGainStep) * 5.0 / 6.0;
  final_change = 0.0;
  for (int w = 0; w < TrimGainWindows; w++) begin
    phase_means(TrimGainWindowUs * ClocksPerUs, step_mean);
    change = step_mean[TrimGainPhase] - start_mean[TrimGainPhase];
    $display(
        "  %0d us after the step: phase currents %.3f, %.3f, %.3f, %.3f, %.3f, %.3f A, phase %0d moved %.3f A, %.4f A per trim LSB",
        (w + 1) * TrimGainWindowUs, step_mean[0], step_mean[1], step_mean[2], step_mean[3],
        step_mean[4], step_mean[5], TrimGainPhase, change, change / differential);
    final_change = change;
  end
  release u_dut.trim;
  gain = final_change / differential;
  $display("  phase %0d current per differential trim LSB after %0d us: %.4f A", TrimGainPhase,
           TrimGainWindows * TrimGainWindowUs, gain);
  check(
      gain >= TrimGainExpected * (1.0 - TrimGainTolerance) &&
        gain <= TrimGainExpected * (1.0 + TrimGainTolerance),
      $sformatf(
      "%.4f A per trim LSB, %.4f A expected from the path resistance", gain, TrimGainExpected));
  loop_finish();
  case_end();
endtask

task automatic test_balance();
  run_case("balance_natural");
  run_case("balance_programmed");
  run_case("balance_trim_gain");
endtask

`TB_CASE_PROCESS(balance_natural)
`TB_CASE_PROCESS(balance_programmed)
`TB_CASE_PROCESS(balance_trim_gain)

// Load ramp down and up through every phase count with phase management on
localparam int HalfCodesPerAmp = 32;

function automatic logic [31:0] pair_word(real low_amps, real high_amps);
  return 32'(int'(high_amps * HalfCodesPerAmp)) << 16 | 32'(int'(low_amps * HalfCodesPerAmp));
endfunction

int         count_changes = 0;
int         count_reversals = 0;
int         count_last = 6;
int         count_direction = 0;
int         count_seen_min = 6;
int         count_seen_max = 0;
bit         count_watch = 1'b0;
int         bank_checks = 0;
int         bank_misses = 0;
int         bank_check_in = 0;
logic [5:0] count_excluded = '0;
int         excluded_seen = 0;

always @(posedge clk) begin
  if (count_watch) begin
    int count;
    count = $countones(offset_active);

    // Check the banks in use two clocks after each change of the mask
    if (bank_check_in > 0) begin
      bank_check_in--;
      if (bank_check_in == 0) begin
        bank_checks++;
        if (matrix_bank_requested != offset_active || !matrix_ready_now || !offset_ready) begin
          bank_misses++;
          $display(
              "  [%0d us] mask %b in use with bank %b requested, matrix ready %0b, offset ready %0b",
              cycle / ClocksPerUs, offset_active, matrix_bank_requested, matrix_ready_now,
              offset_ready);
        end
      end
    end
    if ((offset_active & count_excluded) != '0) excluded_seen++;
    if (count != count_last) begin
      int direction;
      bank_check_in = 2;
      direction = (count > count_last) ? 1 : -1;
      if (count_direction != 0 && direction != count_direction) count_reversals++;
      count_direction = direction;
      count_changes++;
      $display("  [%0d us] %0d active phases (%b) at %.1f A", cycle / ClocksPerUs, count,
               offset_active, tb_plant_iload());
      count_last = count;
    end
    if (count < count_seen_min) count_seen_min = count;
    if (count > count_seen_max) count_seen_max = count;
  end
end

task automatic phase_load_ramp();
  phase_ramp_counts("phase_load_ramp", 0.0);
endtask

// Ramp through every phase count, with Gaussian noise of a given rms on every current conversion
task automatic phase_ramp_counts(string name, real iph_noise_lsb);
  real vout_low;
  real vout_high;
  int  down_changes;
  int  down_reversals;
  case_begin(name);
  coupled_start(LoadNominal);
  if (iph_noise_lsb > 0.0) begin
    $display("  current conversions with %.1f LSB rms of noise", iph_noise_lsb);
    iph_adc_setup(10, iph_noise_lsb);
  end
  clocks(settle_us * ClocksPerUs);

  // Thresholds 6, 14, 22, 30 and 38 A with 3 A of hysteresis, 16 periods of dwell
  write_config(config_index("PH_ADD12"), pair_word(6.0, 14.0));
  write_config(config_index("PH_ADD34"), pair_word(22.0, 30.0));
  write_config(config_index("PH_ADD5"), pair_word(38.0, 3.0));
  write_config(config_index("PH_CTRL"), 32'h0000_1001);
  commit_and_wait("phase management on");
  count_last = $countones(offset_active);
  count_changes = 0;
  count_reversals = 0;
  count_direction = 0;
  count_seen_min = 6;
  count_seen_max = 0;
  bank_checks = 0;
  bank_misses = 0;
  count_watch = 1'b1;
  vout_window();

  // 45 A to 3 A and back at 20 A/ms
  tb_plant_load(3.0, 0.02);
  clocks(2500 * ClocksPerUs);
  down_changes   = count_changes;
  down_reversals = count_reversals;
  tb_plant_load(LoadNominal, 0.02);
  clocks(2500 * ClocksPerUs);
  count_watch = 1'b0;
  vout_watch  = 1'b0;
  $display("  ramp down: %0d count changes, %0d reversals; ramp up: %0d changes, %0d reversals",
           down_changes, down_reversals, count_changes - down_changes,
           count_reversals - down_reversals);
  $display("  phase counts from %0d to %0d, Vout %.4f to %.4f V", count_seen_min, count_seen_max,
           vout_min, vout_max);
  $display("  banks of the new set in use after %0d of %0d changes", bank_checks - bank_misses,
           bank_checks);
  check(count_seen_min == 1 && count_seen_max == 6, "not every phase count was reached");
  check(bank_checks == count_changes && bank_misses == 0, $sformatf(
        "banks of the new set not in use after %0d of %0d changes", bank_misses, count_changes));
  check(down_changes == 5 && count_changes == 10, $sformatf(
        "%0d count changes, expected 5 down and 5 up", count_changes));
  check(count_reversals == 1, $sformatf(
        "%0d reversals of the count direction, expected 1", count_reversals));
  check(vout_min > VoutTarget * 0.97 && vout_max < VoutTarget * 1.03,
        "Vout outside 3% during the ramps");
  loop_finish();
  case_end();
endtask

// Load ramp with phase 4 removed by a phase-off: it never returns, and every new set is loaded
task automatic phase_fault_excluded();
  phase_fault_excluded_run("phase_fault_excluded", 1'b1);
endtask

// Load ramp after a phase-off, with the Vout ADC fault at its reset response or only warning
task automatic phase_fault_excluded_run(string name, bit vout_adc_warn);
  status_t status;
  int      down_changes;
  case_begin(name);
  coupled_start(LoadNominal);
  clocks(settle_us * ClocksPerUs);

  // Phase-off on overcurrent. phase_fault_excluded lets the Vout stuck rule only warn, as it did
  // when that rule tripped after a phase was lost, and audit_fault_excluded_reset keeps its reset
  // response.
  reset_responses();
  response_table[FaultOcp] = RespPhaseOff;
  if (vout_adc_warn) response_table[FaultAdcVout] = RespWarn;
  write_responses();
  write_config(config_index("PH_ADD12"), pair_word(6.0, 14.0));
  write_config(config_index("PH_ADD34"), pair_word(22.0, 30.0));
  write_config(config_index("PH_ADD5"), pair_word(38.0, 3.0));
  write_config(config_index("PH_CTRL"), 32'h0000_1001);
  commit_and_wait("phase management and phase-off on");
  clocks(100 * ClocksPerUs);

  // Short winding 4 until its phase-off, then heal it
  fault_baseline();
  tb_plant_winding_fault(4, 0.15);
  for (int i = 0; i < 300 && fault_events.size() == 0; i++) clocks(ClocksPerUs);
  tb_plant_winding_fault(-1, 1.0);
  check(
      fault_events.size() >= 1 && fault_events[0].phase == 4 &&
            fault_events[0].response == RespPhaseOff,
      "no phase-off of phase 4");
  clocks(100 * ClocksPerUs);
  status_read(status);
  check_eq(status.allowed, 6'h2F, "STATUS.ALLOWED without phase 4");

  // 45 A to 3 A and back at 20 A/ms
  count_last = $countones(offset_active);
  count_changes = 0;
  count_reversals = 0;
  count_direction = 0;
  count_seen_min = 6;
  count_seen_max = 0;
  bank_checks = 0;
  bank_misses = 0;
  count_excluded = 6'h10;
  excluded_seen = 0;
  count_watch = 1'b1;
  tb_plant_load(3.0, 0.02);
  clocks(2500 * ClocksPerUs);
  down_changes = count_changes;
  tb_plant_load(LoadNominal, 0.02);
  clocks(2500 * ClocksPerUs);
  count_watch = 1'b0;
  count_excluded = '0;
  $display(
      "  %0d count changes (%0d down), counts %0d to %0d, phase 4 active in %0d clocks, mask %b at the end",
      count_changes, down_changes, count_seen_min, count_seen_max, excluded_seen, offset_active);
  $display("  banks of the new set in use after %0d of %0d changes", bank_checks - bank_misses,
           bank_checks);
  check(excluded_seen == 0, "phase 4 joined a mask after its phase-off");
  check(count_seen_min == 1 && count_seen_max == 5,
        "not every count of the five phases was reached");
  check(down_changes == 4 && count_changes == 8, $sformatf(
        "%0d count changes, expected 4 down and 4 up", count_changes));
  check(bank_checks == count_changes && bank_misses == 0, $sformatf(
        "banks of the new set not in use after %0d of %0d changes", bank_misses, count_changes));
  check_eq(offset_active, 6'h2F, "mask at full load without phase 4");
  check_eq(fault, 0, "fault_o after a phase-off");
  check_eq(u_gates.overlaps, 0, "gate overlaps");
  $display("  %0d fault events, %0d of them Vout ADC faults", fault_events.size(), events_of(
           '{FaultAdcVout}));
  foreach (fault_events[i])
    $display(
        "  event %0d: %s phase %0d %s in clock %0d",
        i,
        fault_events[i].code.name(),
        fault_events[i].phase,
        fault_events[i].response.name(),
        fault_events[i].at
    );
  if (!vout_adc_warn) check_eq(events_of('{FaultAdcVout}), 0, "Vout ADC fault events");
  case_end();
endtask

// A STORE_DATA read of the matrix store that meets the bank load after a commit
task automatic phase_store_load();
  logic        [31:0] word;
  logic        [31:0] data;
  apb_result_t        result;
  longint             ended;
  longint             copy;
  longint             lead;
  longint             starts [3];
  longint             ends   [3];
  longint             ready  [3];
  longint             setup  [3];
  longint             offsets[3];
  longint             copies [3];
  case_begin("phase_store_load");
  reset_dut();
  regs_model_reset();
  clocks(1300);

  // Known words in the matrix store and the offset store
  word = 32'h5A5A_0F0F;
  apb.write(AddrStoreAddr, 32'd5);
  apb.write(AddrStoreData, word);
  apb.write(AddrStoreAddr, 32'h8000 | 32'd7);
  apb.write(AddrStoreData, ~word);

  // Commit once to find the load burst after the copy, then meet it twice inside the burst
  offsets = '{-1, 3, 10};
  for (int round = 0; round < 3; round++) begin
    longint reads_before;
    longint answers_before;
    bit     in_burst;
    write_config(config_index("TLM_CTRL"), 32'(round + 2));
    apb.write(AddrStoreAddr, 32'd5);
    wait_mid_period();
    request_commit(ended);
    copy = next_master_start(ended);
    copies[round] = copy;
    reads_before = matrix_reads;
    answers_before = matrix_answers;
    starts[round] = -1;
    ends[round] = -1;
    in_burst = 1'b0;
    fork
      begin
        longint last_reads;
        last_reads = matrix_reads;
        while (cycle < copy + 200) begin
          @(posedge clk);
          #1;
          if (matrix_reads != last_reads) begin
            if (starts[round] < 0) starts[round] = cycle;
            ends[round] = cycle;
          end
          last_reads = matrix_reads;
        end
      end
      begin
        if (round > 0) begin
          setup[round] = copy + lead + offsets[round];
          apb.align_to(setup[round]);
          apb.transfer(1'b0, AddrStoreData, 32'h0, 4'h0, result);
          ready[round] = result.ready_at;
          check(result.done && !result.slverr, "STORE_DATA read failed");
          check_eq(result.rdata, word, "STORE_DATA word read during the bank load");
        end
      end
    join
    check_eq(matrix_reads - reads_before, 18, "load port reads of the reload");
    check_eq(matrix_answers - answers_before, 18, "load port answers of the reload");
    check(ends[round] - starts[round] == 17, $sformatf(
          "load burst of clocks %0d to %0d is not 18 clocks", starts[round], ends[round]));
    if (round == 0) lead = starts[round] - copy;
    $display("  commit %0d: copy in clock %0d, load burst in clocks %0d to %0d%s", round, copy,
             starts[round], ends[round], round > 0 ? $sformatf
             (", read set up in clock %0d ready in clock %0d", setup[round], ready[round]) : "");
  end

  // The read waits out the burst, and ends the same number of clocks after it both times
  check(starts[0] >= 0 && starts[1] - copies[1] == lead && starts[2] - copies[2] == lead,
        "load burst not at the same clock after each copy");
  check(ready[1] - ends[1] == ready[2] - ends[2], $sformatf(
        "read ended %0d and %0d clocks after the burst", ready[1] - ends[1], ready[2] - ends[2]));
  check(ready[1] > ends[1] && ready[1] - ends[1] <= 5, $sformatf(
        "read ended %0d clocks after the burst", ready[1] - ends[1]));
  check(ready[1] - setup[1] - 1 <= 26 && ready[2] - setup[2] - 1 <= 26,
        "STORE_DATA read waited more than 26 clocks");

  // Without a load the read takes its four wait states, and the offset store is not held
  apb.write(AddrStoreAddr, 32'd5);
  clocks(10);
  setup[0] = cycle + 4;
  apb.align_to(setup[0]);
  apb.transfer(1'b0, AddrStoreData, 32'h0, 4'h0, result);
  check_eq(result.rdata, word, "STORE_DATA word read without a load");
  check(result.ready_at == setup[0] + 5, $sformatf(
        "read without a load set up in clock %0d ended in clock %0d", setup[0], result.ready_at));
  write_config(config_index("TLM_CTRL"), 32'h4);
  apb.write(AddrStoreAddr, 32'h8000 | 32'd7);
  wait_mid_period();
  request_commit(ended);
  copy = next_master_start(ended);
  setup[0] = copy + lead + 3;
  apb.align_to(setup[0]);
  apb.transfer(1'b0, AddrStoreData, 32'h0, 4'h0, result);
  check(result.rdata === ~word, $sformatf(
        "offset store word 0x%08h read during a matrix load, expected 0x%08h", result.rdata, ~word
        ));
  check(result.ready_at == setup[0] + 5, $sformatf(
        "offset store read during a matrix load set up in clock %0d ended in clock %0d",
        setup[0],
        result.ready_at
        ));
  case_end();
endtask

task automatic test_phase();
  run_case("phase_load_ramp");
  run_case("diode_emulation_light");
  run_case("phase_fault_excluded");
  run_case("phase_store_load");
  run_case("diode_emulation_hold_six");
  run_case("diode_emulation_hold_3a");
  run_case("diode_emulation_hold_three");
  run_case("diode_emulation_hold_one");
  run_case("diode_emulation_hold_two");
  run_case("diode_emulation_hold_four");
  run_case("diode_emulation_hold_five");
  run_case("diode_emulation_hold_1a_three");
endtask

`TB_CASE_PROCESS(phase_load_ramp)
`TB_CASE_PROCESS(phase_fault_excluded)
`TB_CASE_PROCESS(phase_store_load)
`TB_CASE_PROCESS(diode_emulation_hold_six)
`TB_CASE_PROCESS(diode_emulation_hold_3a)
`TB_CASE_PROCESS(diode_emulation_hold_three)
`TB_CASE_PROCESS(diode_emulation_hold_one)
`TB_CASE_PROCESS(diode_emulation_hold_two)
`TB_CASE_PROCESS(diode_emulation_hold_four)
`TB_CASE_PROCESS(diode_emulation_hold_five)
`TB_CASE_PROCESS(diode_emulation_hold_1a_three)

// Diode emulation at light load: no phase current below zero by more than the fall of the
// current over the zero-cross path (synchronizer, gate registers and margin, 6 clocks)
localparam real ZeroCrossClocks = 6.0;

real current_floor[6];
bit floor_watch = 1'b0;

// Trace of Vout, the phase currents and the manager every 50 us while the case runs
bit de_trace = 1'b0;
int de_trace_clock = 0;
real de_trace_low;
real de_trace_high;
real de_trace_iph_low[6];

always @(posedge clk) begin
  if (de_trace) begin
    if (de_trace_clock == 0 || vout_volts < de_trace_low) de_trace_low = vout_volts;
    if (de_trace_clock == 0 || vout_volts > de_trace_high) de_trace_high = vout_volts;
    foreach (de_trace_iph_low[k])
    if (de_trace_clock == 0 || iph_amps[k] < de_trace_iph_low[k]) de_trace_iph_low[k] = iph_amps[k];
    de_trace_clock++;
    if (de_trace_clock == 50 * ClocksPerUs) begin
      $display(
          "  [%0d us] load %.2f A, Vout %.3f to %.3f V, active %b, diode emulation %0b, duty %0d, lowest currents %.2f %.2f %.2f %.2f %.2f %.2f A, fault %0b",
          cycle / ClocksPerUs, tb_plant_iload(), de_trace_low, de_trace_high,
          u_dut.phase_ctrl.active, u_dut.phase_ctrl.de_on, u_dut.common_duty.duty,
          de_trace_iph_low[0], de_trace_iph_low[1], de_trace_iph_low[2], de_trace_iph_low[3],
          de_trace_iph_low[4], de_trace_iph_low[5], fault);
      de_trace_clock = 0;
    end
  end
end

// Report every mode or mask change and every compensator preload while the case runs, and with
// +DE_TRACE_US=n a line every n us as well
int          de_event_period = 0;
int          de_event_clock = 0;
logic        de_event_on_q = 1'b0;
phase_mask_t de_event_active_q = '0;

function automatic string de_event_state();
  return $sformatf(
      "load %.2f A, Vout %.3f V, active %b, de %0b, u %0d, duty %0d, T %0d, mean T %0d, de total %0d, settled %0b, sag %0b, iph %.2f %.2f %.2f %.2f %.2f %.2f A",
      tb_plant_iload(),
      vout_volts,
      u_dut.phase_ctrl.active,
      u_dut.phase_ctrl.de_on,
      u_dut.common_duty.duty,
      u_dut.scaled_duty.duty,
      u_dut.phase_total,
      u_dut.phase_mean_total,
      u_dut.de_total,
      u_dut.phase_settled,
      u_dut.phase_sag,
      iph_amps[0],
      iph_amps[1],
      iph_amps[2],
      iph_amps[3],
      iph_amps[4],
      iph_amps[5]
  );
endfunction

initial void'($value$plusargs("DE_TRACE_US=%d", de_event_period));

always @(posedge clk) begin
  if (de_trace) begin
    if (u_dut.phase_ctrl.de_on != de_event_on_q || u_dut.phase_ctrl.active != de_event_active_q)
      $display("  [%.2f us] mode change: %s", real'(cycle) / ClocksPerUs, de_event_state());
    if (u_dut.preload.valid)
      $display(
          "  [%.2f us] preload u %0d error %0d (seq %0b, transient %0b, phase %0b): %s",
          real'(cycle) / ClocksPerUs,
          u_dut.preload.duty,
          int'($signed(
              u_dut.preload.error
          )),
          u_dut.seq_preload.valid,
          u_dut.transient_preload.valid,
          u_dut.phase_preload.valid,
          de_event_state()
      );
    if (de_event_period > 0 && ++de_event_clock >= de_event_period * ClocksPerUs) begin
      $display("  [%.2f us] %s", real'(cycle) / ClocksPerUs, de_event_state());
      de_event_clock = 0;
    end
  end
  de_event_on_q = u_dut.phase_ctrl.de_on;
  de_event_active_q = u_dut.phase_ctrl.active;
end

always @(posedge clk) begin
  if (floor_watch) begin
    foreach (current_floor[k])
    if (offset_active[k] && iph_amps[k] < current_floor[k]) current_floor[k] = iph_amps[k];
  end
end

// Diode emulation as STATUS.DIODE_EMU shows it
task automatic diode_emulation_read(output bit on);
  logic [31:0] data;
  apb.read(AddrStatus, data);
  on = data[22];
endtask

// Write the thresholds and diode-emulation settings of the light-load cases
task automatic write_light_load_settings();
  write_config(config_index("PH_ADD12"), pair_word(6.0, 14.0));
  write_config(config_index("PH_ADD34"), pair_word(22.0, 30.0));
  write_config(config_index("PH_ADD5"), pair_word(38.0, 3.0));
  write_config(config_index("PH_DE"), pair_word(4.0, 1.0));
  write_config(config_index("PH_CTRL"), 32'h0000_1003);
endtask

task automatic diode_emulation_light();
  real allowed;
  real lowest;
  bit de_on;
  longint pulses_before[6];
  case_begin("diode_emulation_light");
  coupled_start(LoadNominal);
  clocks(settle_us * ClocksPerUs);
  write_light_load_settings();
  commit_and_wait("phase management and diode emulation on");
  fault_events.delete();
  de_trace_clock = 0;
  de_trace = 1'b1;
  tb_plant_load(1.5, 0.05);
  clocks(1500 * ClocksPerUs);
  foreach (current_floor[k]) current_floor[k] = 1.0e9;
  floor_watch = 1'b1;
  vout_window();
  clocks(500 * ClocksPerUs);
  floor_watch = 1'b0;
  vout_watch = 1'b0;

  // One active winding falls at Vout over its own inductance while its low side conducts
  allowed = -VoutTarget / 2.0e-6 * ZeroCrossClocks / 480.0e6;
  lowest = 1.0e9;
  foreach (current_floor[k]) if (current_floor[k] < lowest) lowest = current_floor[k];
  $display("  %b active at 1.5 A: lowest phase current %.3f A (limit %.3f A), Vout %.4f to %.4f V",
           offset_active, lowest, allowed, vout_min, vout_max);
  check(lowest < 1.0e9, "no active phase observed");
  check(lowest >= allowed, $sformatf(
        "phase current %.3f A below zero beyond the zero-cross delay", lowest));
  check(vout_min > VoutTarget * 0.99 && vout_max < VoutTarget * 1.01,
        "Vout outside 1% in diode emulation");
  diode_emulation_read(de_on);
  check(de_on, "diode emulation off at 1.5 A");

  // Back to 10 A: diode emulation ends and the phases switch in forced conduction again
  foreach (pulses_before[k]) pulses_before[k] = hs_pulses[k];
  vout_window();
  tb_plant_load(10.0, 0.05);
  clocks(1000 * ClocksPerUs);
  vout_watch = 1'b0;
  diode_emulation_read(de_on);
  $display("  %b active at 10 A, diode emulation %0b, Vout %.4f to %.4f V", offset_active, de_on,
           vout_min, vout_max);
  de_trace = 1'b0;
  foreach (fault_events[i])
    $display(
        "  fault event %0d: %s phase %0d response %s in clock %0d",
        i,
        fault_events[i].code.name(),
        fault_events[i].phase,
        fault_events[i].response.name(),
        fault_events[i].at
    );
  check(!de_on, "diode emulation still on at 10 A");
  foreach (pulses_before[k])
    if (offset_active[k])
      check(hs_pulses[k] > pulses_before[k], $sformatf("phase %0d not switching at 10 A", k));
  check(vout_min > VoutTarget * 0.97 && vout_max < VoutTarget * 1.03,
        "Vout outside 3% on the return to forced conduction");
  loop_finish();
  case_end();
endtask

`TB_CASE_PROCESS(diode_emulation_light)

// Diode emulation held at a steady light load with a fixed number of active phases
localparam real DeHoldStartLoad = 10.0;
localparam real DeHoldRampSlew = 0.5;
localparam longint DeHoldUs = 400;
localparam longint DeEntryLimitUs = 800;

// Six add thresholds far above the load and the shed hysteresis that puts the others below zero
localparam int DeHoldAddHigh = 4000;
localparam int DeHoldShedHyst = 1024;

// At the nominal input the entry duty differs from the discontinuous duty of the true load only
// by the rounding of h, the self inductances (1.96 to 2.05 uH) and the small error of the cluster
// total, which the steps of a sixteenth remove. Steps come at least 768 values of u (160 us)
// apart, so two fit in the hold window, and the band is two steps either way.
localparam real DeEntryLow = 256.0 / 289.0;
localparam real DeEntryHigh = 256.0 / 225.0;

// Entry of diode emulation, its first preload and the clocks with it off while watched
longint de_hold_entry_at = -1;
longint de_hold_preload_at = -1;
int     de_hold_preload_duty = -1;
int     de_hold_preload_means     [3];
longint de_hold_off_clocks = 0;
bit     de_hold_watch = 1'b0;
logic   de_hold_on_q = 1'b0;

// Block mean of the cluster total over the last eight clocks, newest first
int     de_hold_mean_history      [8];

always @(posedge clk) begin
  if (de_hold_entry_at < 0 && u_dut.u_phase.ctrl_o.de_on === 1'b1 && de_hold_on_q !== 1'b1)
    de_hold_entry_at = cycle;

  // Keep the block means of clocks v - 4 to v - 6 for a preload that carries the duty of clock v
  if (de_hold_entry_at >= 0 && de_hold_preload_at < 0 && u_dut.phase_preload.valid === 1'b1) begin
    de_hold_preload_at   = cycle;
    de_hold_preload_duty = int'(u_dut.phase_preload.duty);
    foreach (de_hold_preload_means[i]) de_hold_preload_means[i] = de_hold_mean_history[4+i];
  end
  if (de_hold_watch && u_dut.u_phase.ctrl_o.de_on !== 1'b1) de_hold_off_clocks++;
  de_hold_on_q <= u_dut.u_phase.ctrl_o.de_on;

  // Shift the block mean history
  for (int i = 7; i > 0; i--) de_hold_mean_history[i] = de_hold_mean_history[i-1];
  de_hold_mean_history[0] = int'($signed(u_dut.u_phase.mean_total_o));
end

// Entry duty from a block mean on a number of phases. The continuous duty that bounds it lies
// near 16,400 at 12 V from 48 V, far above every light-load entry duty, so it is left out.
function automatic int entry_duty(int mean, int count);
  longint reciprocal;
  longint half_codes;
  reciprocal = (count > 0) ? (longint'(32768) + count / 2) / count : 0;
  half_codes = (longint'(mean) * reciprocal + 16384) >>> 15;
  if (half_codes < 0) half_codes = 0;
  if (half_codes > 255) half_codes = 255;
  return int'($sqrt(1491308.0 * real'(half_codes)));
endfunction

// Start at 10 A with a fixed phase count, ramp the load down, and follow diode emulation from its
// entry on: it must hold, with an entry duty near the one the load needs
task automatic diode_emulation_hold(string name, int count, real load);
  int     add             [6];
  bit     ok;
  bit     de_on;
  longint limit;
  real    iload;
  real    per_phase;
  real    expected_u;
  real    expected_on;
  real    on_fine;
  int     active_at_entry;
  int     mask_at_entry;
  int     mean_total;
  int     formula_duty;
  bit     formula_match;
  case_begin(name);
  coupled_start(DeHoldStartLoad);

  // Shorten power good to four master periods
  config_now("SEQ_PGOOD", 32'h0004_0096);
  clocks(400 * ClocksPerUs);
  wait_pgood(500, ok);
  if (!ok) begin
    case_end();
    return;
  end

  // Keep exactly count phases: add thresholds out of reach from count on, zero below it
  for (int n = 1; n <= 5; n++) add[n] = (n >= count) ? DeHoldAddHigh : 0;
  write_config(config_index("PH_ADD12"), 32'(add[1]) | 32'(add[2]) << 16);
  write_config(config_index("PH_ADD34"), 32'(add[3]) | 32'(add[4]) << 16);
  write_config(config_index("PH_ADD5"), 32'(add[5]) | 32'(DeHoldShedHyst) << 16);
  write_config(config_index("PH_DE"), pair_word(6.25, 1.0));
  write_config(config_index("PH_CTRL"), 32'h0000_1003);
  commit_and_wait("phase management and diode emulation on");
  limit = cycle + 400 * ClocksPerUs;
  while ($countones(regs_active) != count && cycle < limit) clocks(10);
  $display("  %b active at %.0f A, Vout %.4f V, u %0d", regs_active, DeHoldStartLoad, vout_volts,
           comp_last_duty);
  check_eq($countones(regs_active), count, "active phases before the ramp");
  fault_events.delete();

  // Ramp down and wait for the entry
  de_hold_entry_at   = -1;
  de_hold_preload_at = -1;
  de_hold_off_clocks = 0;
  tb_plant_load(load, DeHoldRampSlew);
  limit = cycle + DeEntryLimitUs * ClocksPerUs;
  while (de_hold_entry_at < 0 && cycle < limit) clocks(10);
  if (de_hold_entry_at < 0) begin
    error($sformatf("no diode emulation within %0d us of the ramp to %.1f A", DeEntryLimitUs, load
          ));
    case_end();
    return;
  end
  iload = tb_plant_iload();
  active_at_entry = $countones(regs_active);
  mask_at_entry = int'(regs_active);
  mean_total = int'($signed(u_dut.phase_mean_total));
  de_hold_watch = 1'b1;
  vout_window();

  // Measure the high-side pulses of the third to sixth master periods after the entry
  clocks(2 * RipplePeriodClocks);
  u_gates.on_sum   = 0;
  u_gates.on_count = 0;
  clocks(4 * RipplePeriodClocks);
  on_fine = real'(u_gates.on_sum) / real'(u_gates.on_count > 0 ? u_gates.on_count : 1);

  // Discontinuous-conduction duty of the true load per phase, at 48 V where u is the duty word
  per_phase = iload / real'(active_at_entry) / 0.03125;
  expected_u = $sqrt(1491308.0 * per_phase);
  expected_on = expected_u * 19200.0 / 65536.0;
  $display(
      "  diode emulation on at %.1f us with %0d phases at %.2f A, block mean of the total %0d half codes: entry preload u %0d, high-side pulses %.1f fine steps over %0d, discontinuous duty of the load u %.0f (%.1f fine steps)",
      real'(de_hold_entry_at) / real'(ClocksPerUs), active_at_entry, iload, mean_total,
      de_hold_preload_duty, on_fine, u_gates.on_count, expected_u, expected_on);

  // Hold to the end of the window
  while (cycle < de_hold_entry_at + DeHoldUs * ClocksPerUs) clocks(10);
  de_hold_watch = 1'b0;
  vout_watch = 1'b0;
  diode_emulation_read(de_on);
  $display(
      "  %0d us after the entry: STATUS.DIODE_EMU %0b, %0d clocks out of diode emulation, Vout %.4f to %.4f V",
      DeHoldUs, de_on, de_hold_off_clocks, vout_min, vout_max);
  check_eq(active_at_entry, count, "active phases at the entry");

  // The reset shedding order keeps phases 0 to count - 1
  check_eq(mask_at_entry, (1 << count) - 1, "active mask at the entry");
  check(de_hold_preload_at >= 0, "no entry preload");

  // Entry preload from the block mean by the formula, with one clock of slack for the mean
  formula_match = 1'b0;
  foreach (de_hold_preload_means[i])
    if (de_hold_preload_duty == entry_duty(de_hold_preload_means[i], active_at_entry))
      formula_match = 1'b1;
  formula_duty = entry_duty(de_hold_preload_means[1], active_at_entry);
  $display("  entry duty by the formula from the block mean %0d: u %0d (%.3f of the load's)",
           de_hold_preload_means[1], formula_duty, real'(formula_duty) / expected_u);
  check(formula_match, $sformatf(
        "entry preload u %0d against u %0d from the block mean %0d on %0d phases",
        de_hold_preload_duty,
        formula_duty,
        de_hold_preload_means[1],
        active_at_entry
        ));

  // Entry preload and pulses against the load
  check(
      de_hold_preload_duty >= DeEntryLow * expected_u &&
    de_hold_preload_duty <= DeEntryHigh * expected_u,
      $sformatf(
      "entry preload u %0d (%.3f) against %.0f for %.2f A on %0d phases",
      de_hold_preload_duty,
      real'(de_hold_preload_duty) / expected_u,
      expected_u,
      iload,
      active_at_entry
      ));
  check(
      u_gates.on_count > 0 && on_fine >= DeEntryLow * expected_on &&
    on_fine <= DeEntryHigh * expected_on,
      $sformatf(
      "high-side pulses %.1f fine steps (%.3f) after the entry against %.1f",
      on_fine,
      on_fine / expected_on,
      expected_on
      ));
  check_eq(de_hold_off_clocks, 0, "clocks out of diode emulation after the entry");
  check(de_on, "STATUS.DIODE_EMU clear at the end of the window");
  check(vout_min > VoutTarget * 0.99 && vout_max < VoutTarget * 1.01, $sformatf(
        "Vout %.4f to %.4f V in diode emulation, outside 1%%", vout_min, vout_max));
  foreach (fault_events[i])
    $display(
        "  fault event %0d: %s phase %0d response %s in clock %0d",
        i,
        fault_events[i].code.name(),
        fault_events[i].phase,
        fault_events[i].response.name(),
        fault_events[i].at
    );
  check_eq(fault_events.size(), 0, "fault events");
  loop_finish();
  case_end();
endtask

task automatic diode_emulation_hold_six();
  diode_emulation_hold("diode_emulation_hold_six", 6, 1.5);
endtask

task automatic diode_emulation_hold_3a();
  diode_emulation_hold("diode_emulation_hold_3a", 6, 3.0);
endtask

task automatic diode_emulation_hold_three();
  diode_emulation_hold("diode_emulation_hold_three", 3, 1.5);
endtask

task automatic diode_emulation_hold_one();
  diode_emulation_hold("diode_emulation_hold_one", 1, 1.5);
endtask

task automatic diode_emulation_hold_two();
  diode_emulation_hold("diode_emulation_hold_two", 2, 1.5);
endtask

task automatic diode_emulation_hold_four();
  diode_emulation_hold("diode_emulation_hold_four", 4, 1.5);
endtask

task automatic diode_emulation_hold_five();
  diode_emulation_hold("diode_emulation_hold_five", 5, 1.5);
endtask

// A second light load on three phases. At 1 A the cluster total, which reads 0.44 to 0.47 A low
// at three phases, still lies well above zero, so the entry condition holds.
task automatic diode_emulation_hold_1a_three();
  diode_emulation_hold("diode_emulation_hold_1a_three", 3, 1.0);
endtask
