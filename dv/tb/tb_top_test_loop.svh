// Closed-loop tests with the plant

// Plant control through the glue
import "DPI-C" function void tb_plant_load(
  input real amps,
  input real slew
);
import "DPI-C" function void tb_plant_vin(input real volts);
import "DPI-C" function void tb_plant_spikes(
  input real fraction,
  input real run_fraction,
  input real lead,
  input real lag
);
import "DPI-C" function int tb_plant_min_dead(
  input int phase,
  input int which
);
import "DPI-C" function int tb_plant_min_on(input int phase);
import "DPI-C" function int tb_plant_shoot_through();

localparam longint ClocksPerUs = 480;

// Time the loop gets from its cold start before a case measures its regulation. The
// compensator starts from an empty history, and its integral gain needs about 2 ms to bring
// the duty up. +SETTLE_US overrides it.
longint settle_us = 2500;
localparam real VoutTarget = 12.0;

// Load of the closed-loop cases. Every phase current stays positive there, where the
// floating-point steady state and the plant agree.
localparam real LoadNominal = 45.0;
localparam real LoadStepped = 50.0;

// Coefficient banks and floating-point duties of the operating points
int     bank_codes           [2]      [7];
real    expect_duty          [string];
bit     expect_loaded = 1'b0;

// Plant Vout over a window
bit     vout_watch = 1'b0;
real    vout_min;
real    vout_max;
real    vout_sum;
longint vout_count;
real    iph_sum              [6];
real    iph_peak             [6];

always @(posedge clk) begin
  if (vout_watch) begin
    if (vout_volts < vout_min) vout_min = vout_volts;
    if (vout_volts > vout_max) vout_max = vout_volts;
    vout_sum += vout_volts;
    vout_count++;
    foreach (iph_sum[k]) iph_sum[k] += iph_amps[k];
    foreach (iph_peak[k]) if (iph_amps[k] > iph_peak[k]) iph_peak[k] = iph_amps[k];
  end
end

// Count the rises of fault_o
longint fault_rises = 0;
logic   fault_q = 1'b0;

always @(posedge clk) begin
  if (rst_n && fault === 1'b1 && fault_q !== 1'b1) fault_rises++;
  fault_q <= fault;
end

// Start a Vout window
function automatic void vout_window();
  vout_min   = 1.0e9;
  vout_max   = -1.0e9;
  vout_sum   = 0.0;
  vout_count = 0;
  foreach (iph_sum[k]) iph_sum[k] = 0.0;
  foreach (iph_peak[k]) iph_peak[k] = -1.0e9;
  u_comparators.ocp_rises = 0;
  vout_watch = 1'b1;
endfunction

// Read the expectations that the floating-point scripts computed
function automatic bit load_expectations();
  string path;
  int    file;
  string kind;
  if (expect_loaded) return 1'b1;
  if (!$value$plusargs("LOOP_EXPECT=%s", path)) path = "build/tb/loop_expect.txt";
  file = $fopen(path, "r");
  if (file == 0) begin
    error($sformatf("no loop expectations in %s (run dv/tb/tb_loop_expect.py)", path));
    return 1'b0;
  end
  while ($fscanf(
      file, "%s", kind
  ) == 1) begin
    if (kind == "bank") begin
      int index;
      void'($fscanf(file, "%d", index));
      for (int i = 0; i < 7; i++) void'($fscanf(file, "%d", bank_codes[index][i]));
    end else if (kind == "point") begin
      string name;
      real   vin;
      real   load;
      real   vref;
      real   duty;
      void'($fscanf(file, "%s %f %f %f %f", name, vin, load, vref, duty));
      expect_duty[name] = duty;
    end
  end
  $fclose(file);
  expect_loaded = 1'b1;
  return 1'b1;
endfunction

// Vref register value for a target voltage
function automatic logic [31:0] vref_code(real volts);
  return 32'(longint'($floor(volts / VoutLsb * 256.0 + 0.5)));
endfunction

// Reset the observers' figures
function automatic void observer_clear();
  fault_rises = 0;
  path_skipped = 0;
  comp_words = 0;
  comp_errors = 0;
  dpwm_errors = 0;
  dpwm_updates = 0;
  dpwm_missed = 0;
  path_samples = 0;
  path_errors = 0;
  path_latency_min = -1;
  path_latency_max = 0;
  sample_compared = 0;
  sample_errors = 0;
  sample_tainted = 0;
  sample_missing = 0;
endfunction

// Bring the loop up from a prebiased output at a load
// The floating-point response puts the grid at position 50, so the cases that compare with
// it fix the grid there, and the others leave the automatic choice on.
task automatic loop_start(real load, int vout_latency = 20, bit grid_fixed = 1'b1, real vin = 48.0);
  int start_error;
  if (!load_expectations()) return;
  void'($value$plusargs("SETTLE_US=%d", settle_us));
  progress_on   = 1'b1;
  path_check_on = 1'b0;
  reset_dut();
  start_error = tb_plant_start(vin, load, VoutTarget, int'($urandom));
  check(start_error == 0, "plant start failed");
  regs_model_reset();
  observer_clear();
  check(comp_observers == 1 && dpwm_observers == 1 && sample_observers == 1, $sformatf(
        "observers bound: comp %0d, dpwm %0d, sample %0d",
        comp_observers,
        dpwm_observers,
        sample_observers
        ));
  u_vout_adc.clear();
  u_vout_adc.latency   = vout_latency;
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

  // Coefficients, reference and limits, then enable
  for (int i = 0; i < 7; i++) write_config(config_index("CMP_B0_B0") + i, 32'(bank_codes[0][i]));
  write_config(config_index("CMP_VREF"), vref_code(VoutTarget));
  if (grid_fixed) write_config(config_index("SMP_GRID"), 32'h005F_0032);
  commit_and_wait("loop configuration");
  apb.write(AddrCtrl, CtrlEn);
  ctrl_keep = CtrlEn;
  path_enable();
endtask

// Check the path of every sample from the first one after the channels are released
task automatic path_enable();
  longint limit;
  path_check_on = 1'b0;
  limit = cycle + 4 * 1250;
  do begin
    clocks(1);
  end while (cycle < limit && (kill_seen_at[0] >= cycle - 2 || kill_seen_at[1] >= cycle - 2 ||
                               kill_seen_at[2] >= cycle - 2 || kill_seen_at[3] >= cycle - 2 ||
                               kill_seen_at[4] >= cycle - 2 || kill_seen_at[5] >= cycle - 2));
  check(cycle < limit, "channels still killed four master periods after the enable");
  path_expect.delete();
  path_check_on = 1'b1;
endtask

// Duty in use of every phase at its update points over a window, against the
// floating-point steady-state duty
task automatic duty_window(longint length, string point, string what, output real mean,
                           output real worst);
  real    expected;
  longint count;
  foreach (dpwm_duties[k]) dpwm_duties[k].delete();
  comp_duties.delete();
  dpwm_log = 1'b1;
  comp_log = 1'b1;
  u_gates.on_sum = 0;
  u_gates.on_count = 0;
  clocks(length);
  if (u_gates.on_count > 0)
    $display(
        "  %s: mean high-side pulse %.1f fine steps, %.2f duty LSB",
        what,
        real'(u_gates.on_sum) / real'(u_gates.on_count),
        real'(u_gates.on_sum) / real'(u_gates.on_count) * 65536.0 / 19200.0
    );
  dpwm_log = 1'b0;
  comp_log = 1'b0;
  expected = expect_duty[point];
  mean = 0.0;
  worst = 0.0;
  count = 0;
  foreach (dpwm_duties[k]) begin
    foreach (dpwm_duties[k][i]) begin
      real deviation;
      mean += real'(dpwm_duties[k][i]);
      count++;
      deviation = real'(dpwm_duties[k][i]) - expected;
      if (deviation < 0.0) deviation = -deviation;
      if (deviation > worst) worst = deviation;
    end
  end
  if (count > 0) mean = mean / real'(count);
  foreach (dpwm_duties[k]) begin
    real phase_mean;
    phase_mean = 0.0;
    foreach (dpwm_duties[k][i]) phase_mean += real'(dpwm_duties[k][i]);
    if (dpwm_duties[k].size() > 0)
      $display(
          "    phase %0d: %0d duties from %0d to %0d, mean %.1f",
          k,
          dpwm_duties[k].size(),
          dpwm_duties[k].min() [0],
          dpwm_duties[k].max() [0],
          phase_mean / real'(dpwm_duties[k].size())
      );
  end
  check(count > 0, {what, ": no update points"});
  $display("  %s: %0d phase duties, mean %.2f, floating-point %.2f, largest deviation %.2f LSB",
           what, count, mean, expected, worst);
  if (comp_duties.size() > 0)
    $display(
        "  %s: common duty words from %0d to %0d over %0d samples",
        what,
        comp_duties.min() [0],
        comp_duties.max() [0],
        comp_duties.size()
    );
  check(worst <= 2.0, $sformatf(
        "%s: duty %.2f LSB from the floating-point response (limit 2)", what, worst));
endtask

// Gate records of the plant against the programmed dead times and minimum on-time, an
// independent check of the edge cells. Pulses cut by a reset are left out with cut_pulses.
task automatic plant_records(bit cut_pulses);
  int dead_rise_min = 1 << 30;
  int dead_fall_min = 1 << 30;
  int on_min = 1 << 30;
  for (int k = 0; k < 6; k++) begin
    int value;
    value = tb_plant_min_dead(k, 0);
    if (value >= 0 && value < dead_rise_min) dead_rise_min = value;
    value = tb_plant_min_dead(k, 1);
    if (value >= 0 && value < dead_fall_min) dead_fall_min = value;
    value = tb_plant_min_on(k);
    if (value >= 0 && value < on_min) on_min = value;
  end
  $display(
      "  plant records: dead times from %0d (rise) and %0d (fall) fine steps, pulses from %0d, %0d clocks of shoot-through",
      dead_rise_min, dead_fall_min, on_min, tb_plant_shoot_through());
  check_eq(tb_plant_shoot_through(), 0, "clocks of shoot-through in the plant");
  check(dead_rise_min >= u_gates.dead_rise && dead_fall_min >= u_gates.dead_fall,
        "plant saw a dead time below its programmed value");
  if (!cut_pulses) check(on_min >= 320, "plant saw a pulse below the minimum on-time");
endtask

// Checks every fault-free closed-loop case ends with
task automatic loop_finish(bit expect_missing = 1'b0, bit cut_pulses = 1'b0);
  logic [31:0] data;
  plant_records(cut_pulses);
  check(comp_words > 0, "compensator observer compared nothing");
  check(sample_compared > 0, "sampling observer compared nothing");
  check(path_samples > 0, "no path latency measured");
  check(dpwm_updates > 0, "no update points observed");
  check_eq(dpwm_missed, 0, "missed updates in a fault-free run");
  apb.read(AddrCntMissed, data);
  check_eq(data, dpwm_missed, "CNT_MISSED against the observed missed updates");
  if (!expect_missing) check_eq(sample_missing, 0, "missing Vout samples");
  check_eq(fault_rises, 0, "rises of fault_o");
  check_eq(path_skipped, 0, "samples whose phases were all killed");
  check_eq(u_gates.overlaps, 0, "gate overlaps");
  $display("  path latency %0d to %0d clocks over %0d samples, %0d update points, %0d missed",
           path_latency_min, path_latency_max, path_samples, dpwm_updates, dpwm_missed);
  $display("  model comparisons: %0d duty words, %0d clean samples (%0d tainted, %0d missing)",
           comp_words, sample_compared, sample_tainted, sample_missing);
  $display("  %0d Vout requests, closest %0d clocks apart (limit %0d)", u_vout_adc.requests,
           u_vout_adc.min_spacing, VoutReqSpacing);
endtask

task automatic test_loop();
  run_case("loop_steady");
  run_case("loop_settled");
  run_case("loop_reference_step");
  run_case("loop_load_step");
  run_case("loop_constant_on_time");
endtask

`TB_CASE_PROCESS(loop_steady)
`TB_CASE_PROCESS(loop_settled)
`TB_CASE_PROCESS(loop_constant_on_time)
`TB_CASE_PROCESS(loop_float)
`TB_CASE_PROCESS(loop_reference_step)
`TB_CASE_PROCESS(loop_load_step)
`TB_CASE_PROCESS(latency_sweep)
`TB_CASE_PROCESS(missed_late_valids)
`TB_CASE_PROCESS(spike_inverter)
`TB_CASE_PROCESS(reset_closed_loop)

// Steady-state regulation at six phases
task automatic loop_steady();
  real mean;
  real worst;
  case_begin("loop_steady");
  loop_start(LoadNominal);
  clocks(settle_us * ClocksPerUs);
  vout_window();
  duty_window(200 * ClocksPerUs, "steady", "steady state at 45 A", mean, worst);
  vout_watch = 1'b0;
  $display("  plant Vout %.4f V mean, %.4f to %.4f V", vout_sum / real'(vout_count), vout_min,
           vout_max);
  $display("  %0d overcurrent comparator rises", u_comparators.ocp_rises);
  $display("  plant phase currents %.2f, %.2f, %.2f, %.2f, %.2f, %.2f A mean",
           iph_sum[0] / real'(vout_count), iph_sum[1] / real'(vout_count),
           iph_sum[2] / real'(vout_count), iph_sum[3] / real'(vout_count),
           iph_sum[4] / real'(vout_count), iph_sum[5] / real'(vout_count));
  check(vout_min > VoutTarget * 0.99 && vout_max < VoutTarget * 1.01,
        "Vout outside 1% in steady state");
  loop_finish();
  case_end();
endtask

// Settled loop against the plant's operating point, judged by the rule of reference_settled
task automatic loop_settled();
  case_begin("loop_settled");
  loop_start(LoadNominal);
  clocks(settle_us * ClocksPerUs);
  reference_settled(VoutTarget, "steady");
  loop_finish();
  case_end();
endtask

// No limit cycle: in steady state every phase keeps its on-time, and a pulse may change only
// after the clean Vout stream changed. A changed code stays in the window for 12 samples and in
// the filter history for 3 more, its duty word reaches a phase at its next update point and the
// pulse ends within the period after, and the on-time moves back one period later. So a move
// is counted as following a change within 15 grid intervals and 3 periods of the longest
// master period, plus the path. A change that leaves the window error outside the dead band
// lets the integrator move the duty long after it, so a sample outside the band within the same
// time counts as well. Moves within that time of the start of the record are not judged,
// because their cause may lie before it.
localparam longint MoveWindow = 15 * 104 + 3 * 1248 + 100;

task automatic loop_constant_on_time();
  longint changes       [$];
  longint judged_from;
  longint outside       [$];
  int     moves = 0;
  int     explained = 0;
  int     pulses = 0;
  int     judged = 0;
  int     excusable = 0;
  case_begin("loop_constant_on_time");
  loop_start(LoadNominal);
  clocks(settle_us * ClocksPerUs);

  // Record the clean codes and the high-side pulses at the pins
  comp_sample_at.delete();
  comp_sample_code.delete();
  foreach (u_gates.pulse_end[k]) begin
    u_gates.pulse_end[k].delete();
    u_gates.pulse_width[k].delete();
  end
  comp_log = 1'b1;
  u_gates.pulse_log = 1'b1;
  judged_from = cycle + MoveWindow;
  clocks(1000 * ClocksPerUs);
  comp_log = 1'b0;
  u_gates.pulse_log = 1'b0;
  comp_duties.delete();

  // Find the samples whose code differs from the code one master period earlier, and those
  // whose window error lies outside the dead band, where the integrator still moves the duty
  // after an earlier change
  for (int n = 12; n < comp_sample_code.size(); n++)
    if (comp_sample_code[n] != comp_sample_code[n-12]) changes.push_back(comp_sample_at[n]);
  for (int n = 11; n < comp_sample_code.size(); n++) begin
    longint window_sum;
    longint window_error;
    window_sum = 0;
    for (int j = n - 11; j <= n; j++) window_sum += comp_sample_code[j];
    window_error = (12 * longint'(vref_code(VoutTarget)) - 256 * window_sum) >>> 3;
    if (window_error > 192 || window_error < -192) outside.push_back(comp_sample_at[n]);
  end

  // Every change of a pulse width must follow a stream change. Count the judged pulses that a
  // move would be excused at, so the case shows how much of the record it really judges.
  for (int k = 0; k < 6; k++) begin
    int widths[longint];
    pulses += u_gates.pulse_width[k].size();
    foreach (u_gates.pulse_width[k][i]) widths[u_gates.pulse_width[k][i]] = 1;
    for (int i = 1; i < u_gates.pulse_width[k].size(); i++) begin
      longint at;
      bit     found;
      at = u_gates.pulse_end[k][i] / FineSteps;
      if (at < judged_from) continue;
      found = 1'b0;
      foreach (changes[j]) if (changes[j] <= at && changes[j] > at - MoveWindow) found = 1'b1;
      foreach (outside[j]) if (outside[j] <= at && outside[j] > at - MoveWindow) found = 1'b1;
      judged++;
      if (found) excusable++;
      if (u_gates.pulse_width[k][i] != u_gates.pulse_width[k][i-1]) begin
        moves++;
        if (found) explained++;
        else
          error($sformatf(
                "phase %0d on-time moved from %0d to %0d fine steps in clock %0d with the clean codes unchanged and inside the band",
                k,
                u_gates.pulse_width[k][i-1],
                u_gates.pulse_width[k][i],
                at
                ));
      end
    end
    $display("  phase %0d: %0d pulses, %0d distinct on-times", k, u_gates.pulse_width[k].size(),
             widths.num());
  end
  $display(
      "  %0d clean samples over 1 ms, %0d differ from one master period earlier, %0d with the window error outside the band",
      comp_sample_code.size(), changes.size(), outside.size());
  $display(
      "  %0d on-time moves over %0d pulses, %0d of them after a change of the clean codes or outside the band",
      moves, pulses, explained);
  $display(
      "  a move would be excused at %0d of the %0d judged pulses (%.1f%%), so at least half must be judged",
      excusable, judged, 100.0 * real'(excusable) / real'(judged > 0 ? judged : 1));
  check(2 * excusable <= judged, "a move would be excused at more than half of the judged pulses");
  check(pulses > 6 * 300, "fewer high-side pulses than expected over 1 ms");
  check(comp_sample_code.size() > 4000, "fewer clean samples than expected over 1 ms");
  check_eq(moves - explained, 0,
           "on-time moves with the clean codes unchanged and inside the band");
  loop_finish();
  case_end();
endtask

// Operating points of the floating-point comparison: input voltage and load
task automatic float_point(string point, output real vin, output real load);
  case (point)
    "light": begin
      vin  = 48.0;
      load = 10.0;
    end
    "nominal": begin
      vin  = 48.0;
      load = LoadNominal;
    end
    "full": begin
      vin  = 48.0;
      load = 60.0;
    end
    "vin_low": begin
      vin  = 36.0;
      load = LoadNominal;
    end
    "vin_high": begin
      vin  = 60.0;
      load = LoadNominal;
    end
    "light_vin_low": begin
      vin  = 36.0;
      load = 10.0;
    end
    "light_vin_high": begin
      vin  = 60.0;
      load = 10.0;
    end
    default: begin
      vin  = 0.0;
      load = 0.0;
    end
  endcase
endtask

// Compensator preloads and bank swaps for the record. The replay rewrites its state with each
// preload as the compensator document specifies, so the sequencer's prebias preload and any
// handback are part of the replayed stream.
logic float_bank_q = 1'b0;

always @(posedge clk) begin
  if (float_record != 0 && rst_n === 1'b1) begin
    if (u_dut.preload.valid === 1'b1)
      $fwrite(
          float_record,
          "preload %0d %0d %0d\n",
          cycle,
          u_dut.preload.duty,
          $signed(
              u_dut.preload.error
          )
      );
    if (u_dut.comp_bank !== float_bank_q) $fwrite(float_record, "swap %0d\n", cycle);
  end
  float_bank_q <= u_dut.comp_bank;
end

// Settled closed loop with every accepted sample and every latched duty written to a record,
// which the floating-point compensator of the scripts then replays
task automatic test_float();
  run_case("loop_float");
endtask

task automatic loop_float();
  string  point;
  string  path;
  real    vin;
  real    load;
  real    start_load;
  longint window_start;
  case_begin("loop_float");
  if (!$value$plusargs("POINT=%s", point)) point = "nominal";
  if (!$value$plusargs("FLOAT_RECORD=%s", path)) path = {"build/logs/top_float_", point, ".rec"};
  float_point(point, vin, load);
  if (vin == 0.0) begin
    error($sformatf("unknown operating point %s", point));
    case_end();
    return;
  end
  float_record = $fopen(path, "w");
  if (float_record == 0) begin
    error($sformatf("cannot write the record %s", path));
    case_end();
    return;
  end
  $display("  operating point %s: %.1f V, %.1f A, record %s", point, vin, load, path);
  $fwrite(float_record, "point %s %.3f %.3f\n", point, vin, load);

  // Start at the nominal load at most and ramp to the point's load in regulation. A start into a
  // full constant-current load from a charged output is a sequencing case of its own
  // (seq_start_full_load), and the steady state compared here does not depend on it.
  start_load = (load > LoadNominal) ? LoadNominal : load;
  loop_start(start_load, 20, 1'b1, vin);
  if (load != start_load) begin
    clocks(500 * ClocksPerUs);
    $display("  load ramp from %.1f A to %.1f A at 0.1 A/us", start_load, load);
    tb_plant_load(load, 0.1);
  end
  clocks(settle_us * ClocksPerUs);
  window_start = cycle;
  vout_window();
  clocks(300 * ClocksPerUs);
  vout_watch = 1'b0;
  $fwrite(float_record, "window %0d %0d\n", window_start, cycle);
  $fclose(float_record);
  float_record = 0;
  $display("  plant Vout %.4f V mean, %.4f to %.4f V over the window",
           vout_sum / real'(vout_count), vout_min, vout_max);
  check(vout_min > VoutTarget * 0.99 && vout_max < VoutTarget * 1.01,
        "Vout outside 1% in steady state");
  loop_finish();
  case_end();
endtask

// Settled loop over 200 us at a reference. The dead band stops the integrator wherever the window
// mean lies within half a code of the reference, so the mean clean code must lie within half a
// code of it, and the mean on-time at the pins within half a code of Vout (Vin / 65536 per duty
// LSB) of the floating-point operating point.
task automatic reference_settled(real volts, string point);
  real    code_mean;
  real    on_lsb;
  real    band_lsb;
  real    reference;
  longint code_sum;
  comp_sample_code.delete();
  comp_sample_at.delete();
  u_gates.on_sum   = 0;
  u_gates.on_count = 0;
  vout_window();
  comp_log = 1'b1;
  clocks(200 * ClocksPerUs);
  comp_log   = 1'b0;
  vout_watch = 1'b0;
  comp_duties.delete();
  code_sum = 0;
  foreach (comp_sample_code[n]) code_sum += comp_sample_code[n];
  check(comp_sample_code.size() > 900 && u_gates.on_count > 400,
        "fewer samples or pulses than expected over 200 us");
  reference = real'(vref_code(volts)) / 256.0;
  code_mean = real'(code_sum) / real'(comp_sample_code.size() > 0 ? comp_sample_code.size() : 1);
  on_lsb = real'(u_gates.on_sum) / real'(u_gates.on_count > 0 ? u_gates.on_count : 1) *
      65536.0 / 19200.0;
  band_lsb = 0.5 * VoutLsb / 48.0 * 65536.0;
  $display("  at %.1f V: Vout %.4f V mean, mean clean code %.3f (reference %.3f)", volts,
           vout_sum / real'(vout_count), code_mean, reference);
  $display("  at %.1f V: mean on-time %.2f duty LSB, floating-point %.2f, %.2f apart (band %.2f)",
           volts, on_lsb, expect_duty[point], on_lsb - expect_duty[point], band_lsb);
  check(code_mean >= reference - 0.5 && code_mean <= reference + 0.5, $sformatf(
        "at %.1f V: mean clean code more than half a code from the reference", volts));
  check(
      on_lsb >= expect_duty[point] - band_lsb && on_lsb <= expect_duty[point] + band_lsb, $sformatf(
      "at %.1f V: mean on-time more than half a code of Vout from the floating-point duty", volts));
  check(vout_sum / real'(vout_count) > volts - 0.02 && vout_sum / real'(vout_count) < volts + 0.02,
        $sformatf("Vout mean %.4f V after the step to %.1f V", vout_sum / real'(vout_count), volts
        ));
endtask

// Reference steps up and down. The sampled loop has closed-loop poles with time constants of
// 0.5 to 0.76 ms (comp_response.py, bank 0 at 48 V and 45 A), and the dead band slows the last
// approach because the integrator sees only the error beyond half a code, so each step is given
// 1.2 ms before it is judged.
localparam longint ReferenceSettleUs = 1200;

task automatic loop_reference_step();
  case_begin("loop_reference_step");
  loop_start(LoadNominal);
  clocks(settle_us * ClocksPerUs);
  write_config(config_index("CMP_VREF"), vref_code(12.1));
  commit_and_wait("reference up");
  clocks(ReferenceSettleUs * ClocksPerUs);
  reference_settled(12.1, "reference");
  write_config(config_index("CMP_VREF"), vref_code(VoutTarget));
  commit_and_wait("reference down");
  clocks(ReferenceSettleUs * ClocksPerUs);
  reference_settled(VoutTarget, "steady");
  loop_finish();
  case_end();
endtask

// A small load step
task automatic loop_load_step();
  real mean;
  real worst;
  longint stepped;
  case_begin("loop_load_step");
  loop_start(LoadNominal);
  clocks(settle_us * ClocksPerUs);
  vout_window();
  tb_plant_load(LoadStepped, 10.0);
  stepped = cycle;
  clocks(50 * ClocksPerUs);
  vout_watch = 1'b0;
  $display("  %.0f A to %.0f A at 10 A/us: Vout %.4f to %.4f V in the first 50 us", LoadNominal,
           LoadStepped, vout_min, vout_max);
  check(vout_min > VoutTarget * 0.97, "Vout dipped more than 3% on a 5 A step");
  clocks(350 * ClocksPerUs);
  vout_window();
  duty_window(100 * ClocksPerUs, "load", "steady state at 50 A", mean, worst);
  vout_watch = 1'b0;
  check(vout_min > VoutTarget * 0.99 && vout_max < VoutTarget * 1.01,
        "Vout outside 1% after the step");
  loop_finish();
  case_end();
endtask

// Path latency on every sample with every converter latency from 1 to 40 clocks
task automatic test_latency();
  run_case("latency_sweep");
endtask

task automatic latency_sweep();
  case_begin("latency_sweep");
  loop_start(LoadNominal, 1, 1'b0);
  u_vout_adc.latency_spread = 39;
  clocks(300 * ClocksPerUs);
  u_vout_adc.drop_permille = 20;
  clocks(200 * ClocksPerUs);
  u_vout_adc.drop_permille = 0;
  clocks(100);
  $display("  MainPathLatency %0d clocks (limit 48): measured %0d to %0d over %0d samples",
           MainPathLatency, path_latency_min, path_latency_max, path_samples);
  check(path_latency_min == MainPathLatency && path_latency_max == MainPathLatency,
        "path latency differs from MainPathLatency");
  check(path_latency_max <= 48, "path latency above 48 clocks");
  check(u_vout_adc.dropped > 0, "no missing conversion injected");
  loop_finish(1'b1);
  case_end();
endtask

// Missed updates and missing samples counted exactly under late valids
task automatic test_missed();
  run_case("missed_late_valids");
endtask

task automatic missed_late_valids();
  logic   [31:0] missing_count;
  logic   [31:0] missed_count;
  longint        late_before;
  case_begin("missed_late_valids");
  loop_start(LoadNominal, 30);
  clocks(300 * ClocksPerUs);
  apb.read(AddrCntMissing, missing_count);
  check_eq(missing_count, 0, "CNT_MISSING before the injection");
  late_before = u_vout_adc.late;

  // Valids from 41 clocks after the request on, but before the next request
  u_vout_adc.late_extra = 11;
  u_vout_adc.late_spread = 49;
  u_vout_adc.late_permille = 100;
  clocks(300 * ClocksPerUs);
  u_vout_adc.late_permille = 0;
  clocks(200);
  apb.read(AddrCntMissing, missing_count);
  apb.read(AddrCntMissed, missed_count);
  $display("  %0d late conversions, CNT_MISSING %0d, %0d missed updates observed, CNT_MISSED %0d",
           u_vout_adc.late - late_before, missing_count, dpwm_missed, missed_count);
  check(u_vout_adc.late - late_before > 0, "no late conversion injected");
  check_eq(missing_count, u_vout_adc.late - late_before,
           "CNT_MISSING against the late conversions");
  check_eq(sample_missing, u_vout_adc.late - late_before, "missing samples seen by the observer");
  check_eq(missed_count, dpwm_missed, "CNT_MISSED against the observed missed updates");
  loop_finish(1'b1);
  case_end();
endtask

// Full-scale spikes at inverter edges
task automatic test_spike();
  run_case("spike_inverter");
endtask

task automatic spike_inverter();
  real fraction;
  real deviation;
  longint returned;
  longint spikes;
  case_begin("spike_inverter");
  loop_start(LoadNominal, 20, 1'b0);
  clocks(settle_us * ClocksPerUs);
  returned = u_vout_adc.returned;
  spikes   = u_vout_adc.spikes;
  tb_plant_spikes(1.0, 1.0, 2.0, 8.0);
  u_inverter.spike_permille = 100;
  vout_window();
  clocks(2000 * ClocksPerUs);
  vout_watch = 1'b0;
  u_inverter.spike_permille = 0;
  clocks(200);
  tb_plant_spikes(0.0, 0.0, 0.0, 0.0);
  fraction = real'(u_vout_adc.spikes - spikes) / real'(u_vout_adc.returned - returned);
  deviation = (vout_max - VoutTarget > VoutTarget - vout_min) ? vout_max - VoutTarget :
      VoutTarget - vout_min;
  $display(
      "  %.1f%% of %0d Vout samples were full-scale spikes over 2 ms, %0d inverter edges placed",
      100.0 * fraction, u_vout_adc.returned - returned, u_inverter.timed_edges);
  $display("  Vout %.4f to %.4f V, largest deviation %.2f%% (limit 0.5%%)", vout_min, vout_max,
           100.0 * deviation / VoutTarget);
  check(fraction >= 0.09, "fewer than 9% of the samples were spikes");
  check(deviation <= 0.005 * VoutTarget, "Vout left the 0.5% band");
  check(sample_tainted >= u_vout_adc.spikes - spikes, "spikes not all tainted");
  loop_finish();
  case_end();
endtask

// Reset in mid-traffic with the loop running, and an access in the first clock after it
task automatic test_reset();
  run_case("reset_closed_loop");
endtask

task automatic reset_closed_loop();
  apb_result_t        result;
  logic        [31:0] data;
  longint             first;
  bit                 traffic;
  int                 held_errors;
  case_begin("reset_closed_loop");
  loop_start(LoadNominal);
  clocks(settle_us * ClocksPerUs);

  // Reads in the background until reset cuts one in its access phase
  traffic = 1'b1;
  fork
    while (traffic) apb.transfer(1'b0, AddrTlmVout, 32'h0, 4'h0, result);
    begin
      clocks($urandom_range(200, 20));
      while (!(apb.psel && apb.penable)) @(negedge clk);
      rst_n   = 1'b0;
      traffic = 1'b0;
    end
  join

  // Every output holds its reset value while the block is in reset, up to the second
  // clock of the release
  path_check_on = 1'b0;
  held_errors   = 0;
  for (int i = 0; i < 12; i++) begin
    #1;
    if (hs !== '0 || ls !== '0 || drv_en !== '0 || vout_req !== 1'b0 || iph_req !== '0 ||
        aux_req !== 1'b0 || apb.pready !== 1'b0 || apb.prdata !== '0 || apb.pslverr !== 1'b0 ||
        irq !== 1'b0 || fault !== 1'b0 || pgood !== 1'b0 || ocp_thr !== 8'd200 ||
        ovp_thr !== 12'd3450)
      held_errors++;
    if (i == 10) begin
      #300;
      rst_n = 1'b1;
      first = cycle + 2;
    end
    if (i < 11) @(negedge clk);
  end
  check_eq(held_errors, 0, "clocks with an output off its reset value in reset");

  // A read with its setup phase in the first clock after reset
  apb.align_to(first);
  apb.transfer(1'b0, AddrId, 32'h0, 4'h0, result);
  check(result.done && result.ready_at == first + 2 && result.rdata === IdValue, $sformatf(
        "read in the first clock after reset: ready in clock %0d (first %0d), data 0x%08h",
        result.ready_at,
        first,
        result.rdata
        ));

  // The loop comes back after the configuration is written again
  regs_model_reset();
  observer_clear();
  for (int i = 0; i < 7; i++) write_config(config_index("CMP_B0_B0") + i, 32'(bank_codes[0][i]));
  write_config(config_index("CMP_VREF"), vref_code(VoutTarget));
  commit_and_wait("configuration after reset");
  apb.write(AddrCtrl, CtrlEn);
  ctrl_keep = CtrlEn;
  path_enable();
  clocks(settle_us * ClocksPerUs);
  vout_window();
  clocks(100 * ClocksPerUs);
  vout_watch = 1'b0;
  $display("  after reset: Vout %.4f to %.4f V", vout_min, vout_max);
  check(vout_min > VoutTarget * 0.99 && vout_max < VoutTarget * 1.01,
        "Vout outside 1% after reset");
  loop_finish(1'b0, 1'b1);
  case_end();
endtask
