// Dead times below the lowest dead time

`TB_CASE_PROCESS(dead_below_minimum)

task automatic test_dead();
  run_case("dead_below_minimum");
endtask

// Tainted Vout samples over a window, and the samples decided in it
task automatic dead_taint_window(longint length, output longint tainted, output longint compared);
  longint tainted_before;
  longint compared_before;
  tainted_before  = sample_tainted;
  compared_before = sample_compared;
  clocks(length);
  tainted  = sample_tainted - tainted_before;
  compared = sample_compared - compared_before;
endtask

// Programmed dead times of 7 (rise) and 0 (fall) fine steps act as 16 in every unit. The gates
// and the plant must show exactly 16 from then on, and the sampling observer checks the blanking
// windows and the current samples against the reference model.
//
// The automatic grid keeps every Vout sample clear of the own-edge windows, so the case fixes the
// grid at positions 94 and 95. Six grid points of each master period then fall 4 to 6 clocks
// ahead of a high-side turn-on, where only the rise dead time decides whether the window covers
// them (the window opens own_before clocks plus the dead time ahead of the turn-on).
task automatic dead_below_minimum();
  localparam int RiseProgrammed = 7;
  localparam int FallProgrammed = 0;
  localparam int Effective = 16;
  localparam longint Window = 100 * ClocksPerUs;
  longint tainted_wide;
  longint tainted_narrow;
  longint tainted_edge;
  longint compared;
  int     rise_seen;
  int     fall_seen;
  case_begin("dead_below_minimum");
  loop_start(LoadNominal, 20, 1'b0);
  clocks(300 * ClocksPerUs);

  // Grid at position 94 with the reset dead times of 96 and 64 fine steps
  write_config(config_index("SMP_GRID"), 32'h005F_005E);
  commit_and_wait("grid at position 94");
  clocks(20 * ClocksPerUs);
  dead_taint_window(Window, tainted_wide, compared);
  $display("  position 94, dead times 96 and 64: %0d of %0d samples tainted", tainted_wide,
           compared);

  // Lower both dead times below the minimum
  u_gates.dead_rise = Effective;
  u_gates.dead_fall = Effective;
  write_config(config_index("PWM_DEAD"), (32'(FallProgrammed) << 16) | 32'(RiseProgrammed));
  commit_and_wait("dead times below the minimum");
  clocks(20 * ClocksPerUs);
  dead_taint_window(Window, tainted_narrow, compared);
  $display("  position 94, dead times %0d and %0d: %0d of %0d samples tainted", RiseProgrammed,
           FallProgrammed, tainted_narrow, compared);

  // One clock later the points lie inside the narrower window
  write_config(config_index("SMP_GRID"), 32'h005F_005F);
  commit_and_wait("grid at position 95");
  clocks(20 * ClocksPerUs);
  dead_taint_window(Window, tainted_edge, compared);
  $display("  position 95, dead times %0d and %0d: %0d of %0d samples tainted", RiseProgrammed,
           FallProgrammed, tainted_edge, compared);
  clocks(100 * ClocksPerUs);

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
  $display("  %0d clean samples compared in all", sample_compared);
  check_eq(rise_seen, Effective, "shortest rising dead time at the plant");
  check_eq(fall_seen, Effective, "shortest falling dead time at the plant");
  check(tainted_wide > 0, "no sample tainted at position 94 with the reset dead times");
  check(tainted_narrow < tainted_wide,
        "the rise windows did not narrow when the dead time fell to the minimum");
  check(tainted_edge > tainted_narrow,
        "no sample tainted in the part of the rise window that the effective dead time adds");
  check_eq(sample_errors, 0, "sampling observer mismatches");
  loop_finish();
  case_end();
endtask
