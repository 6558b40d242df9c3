// Dead times below the lowest dead time

`TB_CASE_PROCESS(dead_below_minimum)

task automatic test_dead();
  run_case("dead_below_minimum");
endtask

// Programmed dead times of 7 (rise) and 0 (fall) fine steps act as 16 in every unit. The gates
// and the plant must show exactly 16 from then on, and the sampling observer checks the blanking
// windows and the current samples against the reference model.
task automatic dead_below_minimum();
  localparam int RiseProgrammed = 7;
  localparam int FallProgrammed = 0;
  localparam int Effective = 16;
  longint tainted_before;
  int     rise_seen;
  int     fall_seen;
  case_begin("dead_below_minimum");
  loop_start(LoadNominal, 20, 1'b0);
  clocks(300 * ClocksPerUs);

  // Lower both dead times below the minimum
  u_gates.dead_rise = Effective;
  u_gates.dead_fall = Effective;
  write_config(config_index("PWM_DEAD"), (32'(FallProgrammed) << 16) | 32'(RiseProgrammed));
  commit_and_wait("dead times below the minimum");
  tainted_before = sample_tainted;
  clocks(300 * ClocksPerUs);

  // The shortest dead time of each kind at the plant is the effective one
  rise_seen = 1 << 30;
  fall_seen = 1 << 30;
  for (int k = 0; k < 6; k++) begin
    int value;
    value = tb_plant_min_dead(k, 0);
    check(value >= 0, $sformatf("phase %0d: no rising dead time recorded", k));
    if (value >= 0 && value < rise_seen) rise_seen = value;
    value = tb_plant_min_dead(k, 1);
    check(value >= 0, $sformatf("phase %0d: no falling dead time recorded", k));
    if (value >= 0 && value < fall_seen) fall_seen = value;
  end
  $display("  programmed %0d (rise) and %0d (fall) fine steps, plant saw %0d and %0d",
           RiseProgrammed, FallProgrammed, rise_seen, fall_seen);
  $display("  %0d clean samples compared, %0d tainted since the change", sample_compared,
           sample_tainted - tainted_before);
  check_eq(rise_seen, Effective, "shortest rising dead time at the plant");
  check_eq(fall_seen, Effective, "shortest falling dead time at the plant");
  check(sample_tainted > tainted_before, "no sample tainted by an own edge since the change");
  check_eq(sample_errors, 0, "sampling observer mismatches");
  loop_finish();
  case_end();
endtask
