// DPWM testbench shared state

package tb_dpwm_pkg;

  localparam int unsigned FineSteps = 16;

  // Check counters of the running test
  longint check_count = 0;
  int unsigned error_count = 0;
  int unsigned error_limit = 20;

  // Gate figures of the running test, per phase
  int unsigned stat_pulses[6];
  int unsigned stat_kill_cuts[6];
  longint stat_min_on[6];
  longint stat_min_off[6];
  longint stat_min_dead_hs[6];
  longint stat_min_dead_ls[6];

  // Clear the counters for a new test
  function automatic void clear_test();
    check_count = 0;
    error_count = 0;
    for (int k = 0; k < 6; k++) begin
      stat_pulses[k]      = 0;
      stat_kill_cuts[k]   = 0;
      stat_min_on[k]      = -1;
      stat_min_off[k]     = -1;
      stat_min_dead_hs[k] = -1;
      stat_min_dead_ls[k] = -1;
    end
  endfunction

  // Record one passed check
  function automatic void check_pass();
    check_count++;
  endfunction

  // Record one failed check and print the first few
  function automatic void check_fail(string text);
    check_count++;
    error_count++;
    if (error_count <= error_limit) $display("  FAIL %s", text);
    if (error_count == error_limit + 1) $display("  further failures of this test not printed");
  endfunction

  // Check a condition
  function automatic void check(bit condition, string text);
    if (condition) check_pass();
    else check_fail(text);
  endfunction

  // Format a fine time as clock.fine
  function automatic string fine_str(longint fine_time);
    return $sformatf("%0d.%0d", fine_time / FineSteps, fine_time % FineSteps);
  endfunction

endpackage
