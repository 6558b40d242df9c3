// Protection and reset audit cases

task automatic test_audit();
  run_case("audit_xient_ov_sample");
  run_case("audit_xient_uv_sample");
  run_case("audit_reset_adc");
  run_case("audit_ocp_every_phase");
  run_case("audit_hiccup_readback");
  run_case("audit_irq_sources");
  run_case("audit_soft_start_pin");
  run_case("audit_soft_start_sample");
  run_case("audit_repeat_pin");
  run_case("audit_adciph_every_phase");
  run_case("audit_load_ramp_noise");
  run_case("audit_sat_every_phase");
  run_case("audit_commit_missed");
  run_case("audit_fault_excluded_reset");
  test_audit_response();
  test_review();
endtask

`TB_CASE_PROCESS(audit_xient_ov_sample)
`TB_CASE_PROCESS(audit_xient_uv_sample)
`TB_CASE_PROCESS(audit_reset_adc)
`TB_CASE_PROCESS(audit_ocp_every_phase)
`TB_CASE_PROCESS(audit_hiccup_readback)
`TB_CASE_PROCESS(audit_irq_sources)
`TB_CASE_PROCESS(audit_soft_start_pin)
`TB_CASE_PROCESS(audit_soft_start_sample)
`TB_CASE_PROCESS(audit_repeat_pin)
`TB_CASE_PROCESS(audit_adciph_every_phase)
`TB_CASE_PROCESS(audit_load_ramp_noise)
`TB_CASE_PROCESS(audit_sat_every_phase)
`TB_CASE_PROCESS(audit_commit_missed)
`TB_CASE_PROCESS(audit_fault_excluded_reset)

task automatic audit_xient_ov_sample();
  audit_xient_sample_fault("audit_xient_ov_sample", FaultOv);
endtask

task automatic audit_xient_uv_sample();
  audit_xient_sample_fault("audit_xient_uv_sample", FaultUv);
endtask

// Alternate the code of every Vout conversion between two values
bit audit_alternate = 1'b0;
bit audit_second = 1'b0;
int audit_codes[2];

always @(negedge clk) begin
  if (audit_alternate && vout_req === 1'b1) begin
    audit_second = !audit_second;
    u_vout_adc.stuck_code = audit_codes[int'(audit_second)];
  end
end

// Feed Vout codes beyond a threshold until a run of untainted ones reaches its length, and
// return the valid clock of the sample that completes the run
task automatic audit_code_run(int code, bit above, int run_length, output longint faulting_valid);
  int     run;
  longint limit;
  audit_codes[0] = code;
  audit_codes[1] = above ? code + 4 : code - 4;
  vout_received.delete();
  vout_received_log = 1'b1;
  u_vout_adc.stuck_code = code;
  u_vout_adc.stuck_en = 1'b1;
  audit_alternate = 1'b1;
  run = 0;
  faulting_valid = -1;
  limit = cycle + 60 * 100;
  while (faulting_valid < 0 && cycle < limit) begin
    @(negedge clk);
    while (vout_received.size() > 0) begin
      vout_received_t sample;
      sample = vout_received.pop_front();
      if (sample.tainted) continue;
      if (above ? sample.code >= code : sample.code <= code) run++;
      else run = 0;
      if (run >= run_length && faulting_valid < 0) faulting_valid = sample.valid_at;
    end
  end
  audit_alternate = 1'b0;
  u_vout_adc.stuck_en = 1'b0;
  vout_received_log = 1'b0;
endtask

// A Vout sample fault while qd_transient drives the gates. The budget of the safe-state table
// counts from the vout_valid_i of the sample that completes the run, and the force-on of the
// transient must not hold a gate past it.
task automatic audit_xient_sample_fault(string name, fault_code_e code);
  bit                 ok;
  longint             limit;
  longint             entry_at;
  longint             faulting_valid;
  longint             safe_fine;
  int                 gates_high;
  int                 stuck_code;
  int                 run_length;
  bit                 exited;
  logic        [31:0] ov_word;
  logic        [31:0] data;
  fault_resp_e        applied;
  log_entry_t         entries        [$];
  int                 overflow;
  status_t            status;
  case_begin(name);
  xient_start_up(48.0, ok);
  if (ok) begin
    // Thresholds and responses as reset
    ov_word = config_words[config_index("FLT_OV")].reset;
    if (code == FaultOv) begin
      stuck_code = int'(ov_word[11:0]) + 100;
      run_length = int'(ov_word[15:12]);
    end else begin
      stuck_code = int'(ov_word[27:16]) - 100;
      run_length = int'(ov_word[31:28]);
    end
    applied = applied_response(code, response_table[code], 0, int'(flt_hiccup_word[19:16]));
    $display("  %s: code %0d for %0d untainted samples, response %s", code.name(), stuck_code,
             run_length, applied.name());
    check(applied inside {RespHiccup, RespLatch}, "reset response of the source does not kill");
    status_read(status);
    check(status.state == SeqRegulate && status.pgood, $sformatf(
          "state %s, power good %0b before the step", status.state.name(), status.pgood));

    // Step the load and wait for the entry
    fault_baseline();
    xient_comp_check = 1'b0;
    tb_plant_load(XientLoadHigh, XientStepSlew);
    limit = cycle + 20 * ClocksPerUs;
    while (!xient_active_q && cycle < limit) clocks(1);
    check(xient_active_q, "no transient entry within 20 us of the step");
    entry_at = cycle;

    // Hold the Vout codes past the threshold until the run is complete. The codes alternate,
    // because a code that stays put while the transient moves the duty is a stuck ADC.
    audit_code_run(stuck_code, code == FaultOv, run_length, faulting_valid);
    check(faulting_valid >= 0, "no run of untainted samples completed");
    exited = 1'b0;
    foreach (xient_exits[i])
    if (xient_exits[i] > entry_at && xient_exits[i] <= faulting_valid) exited = 1'b1;
    $display("  run complete by the valid in clock %0d, %0d clocks after the entry, transient %s",
             faulting_valid, faulting_valid - entry_at, exited ? "already handed back" : "active");
    check(!exited, "transient handed back before the faulting sample");

    // Safe state from the faulting valid
    safe_wait(6'h3F, faulting_valid * FineSteps, 64, safe_fine, gates_high);
    safe_report($sformatf("%s during the transient", code.name()), faulting_valid * FineSteps,
                safe_fine, gates_high, 0, 1'b1);
    check(gates_high > 0, "no gate was on to be turned off");
    clocks(20);
    check(u_dut.u_transient.ctrl_o.active !== 1'b1,
          "transient still active 20 clocks after the safe state");

    // Event, log, interrupt, fault_o and status
    limit = cycle + 200;
    while (fault_events.size() == 0 && cycle < limit) clocks(1);
    clocks(40);
    check(fault_events.size() >= 1, "no fault event");
    if (fault_events.size() >= 1)
      check(fault_events[0].code == code && fault_events[0].response == applied, $sformatf(
            "event %s %s, expected %s %s",
            fault_events[0].code.name(),
            fault_events[0].response.name(),
            code.name(),
            applied.name()
            ));
    log_drain(entries, overflow);
    check_eq(overflow, 0, "LOG_STATUS.OVERFLOW");
    check(entries.size() >= 1, "fault log empty");
    if (entries.size() >= 1)
      check_eq(entries[0].entry, log_word(code, 0, applied), "LOG_ENTRY of the trip");
    apb.read(AddrIrqStatus, data);
    check_eq(data[IrqTrip], 1, "IRQ_STATUS.TRIP");
    check_eq(irq, 1, "irq_o with every interrupt enabled");
    status_read(status);
    check_eq(status.fault, 1, "STATUS.FAULT");
    check_eq(fault, 1, "fault_o");
    check_eq(pgood, 0, "pgood_o after the trip");
    if (applied == RespLatch) begin
      check(status.state == SeqLatched, $sformatf(
            "state %s, expected SeqLatched", status.state.name()));
      clocks(20 * ClocksPerUs);
      if (safe_fine >= 0) check_held(6'h3F, safe_fine, "latch after 20 us");
    end else begin
      check(status.state == SeqHiccupWait, $sformatf(
            "state %s, expected SeqHiccupWait", status.state.name()));
      if (safe_fine >= 0) check_held(6'h3F, safe_fine, "hiccup wait");
    end
    tb_plant_load(0.0, 0.0);
  end
  xient_pgood_watch = 1'b0;
  case_end();
endtask

// Set every converter to answer unrequested valids at a code from a clock on
task automatic audit_strays(longint from, longint to);
  u_vout_adc.stray_from = from;
  u_vout_adc.stray_to = to;
  u_vout_adc.stray_code = 4095;
  u_aux_adc.stray_from = from;
  u_aux_adc.stray_to = to;
  u_aux_adc.stray_code = 4095;
  g_iph_adc[0].u_adc.stray_from = from;
  g_iph_adc[1].u_adc.stray_from = from;
  g_iph_adc[2].u_adc.stray_from = from;
  g_iph_adc[3].u_adc.stray_from = from;
  g_iph_adc[4].u_adc.stray_from = from;
  g_iph_adc[5].u_adc.stray_from = from;
  g_iph_adc[0].u_adc.stray_to = to;
  g_iph_adc[1].u_adc.stray_to = to;
  g_iph_adc[2].u_adc.stray_to = to;
  g_iph_adc[3].u_adc.stray_to = to;
  g_iph_adc[4].u_adc.stray_to = to;
  g_iph_adc[5].u_adc.stray_to = to;
  g_iph_adc[0].u_adc.stray_code = 1023;
  g_iph_adc[1].u_adc.stray_code = 1023;
  g_iph_adc[2].u_adc.stray_code = 1023;
  g_iph_adc[3].u_adc.stray_code = 1023;
  g_iph_adc[4].u_adc.stray_code = 1023;
  g_iph_adc[5].u_adc.stray_code = 1023;
endtask

function automatic longint audit_iph_strays();
  return g_iph_adc[0].u_adc.strays + g_iph_adc[1].u_adc.strays + g_iph_adc[2].u_adc.strays +
      g_iph_adc[3].u_adc.strays + g_iph_adc[4].u_adc.strays + g_iph_adc[5].u_adc.strays;
endfunction

// Reset cuts the converter ports in mid-traffic: conversions are in flight, every converter
// answers with full-scale valids through reset and in the first clock after it, and none of
// them may be taken, because no request is waiting
task automatic audit_reset_adc();
  apb_result_t        result;
  logic        [31:0] data;
  longint             first;
  longint             in_flight;
  bit                 traffic;
  int                 held_errors;
  int                 max_code;
  int                 itot_max;
  int                 vin_code;
  int                 release_code;
  case_begin("audit_reset_adc");
  loop_start(10.0);
  clocks(300 * ClocksPerUs);

  // Longest latency, so that every converter has conversions in flight
  u_vout_adc.latency = 40;
  u_aux_adc.latency  = 40;
  iph_adc_setup(40, 0.0);
  clocks(50 * ClocksPerUs);

  // Reset in an APB access phase, a few clocks after a Vout request
  traffic = 1'b1;
  fork
    while (traffic) apb.transfer(1'b0, AddrTlmVout, 32'h0, 4'h0, result);
    begin
      @(posedge clk);
      while (vout_req !== 1'b1) @(posedge clk);
      clocks(5);
      while (!(apb.psel && apb.penable)) @(negedge clk);
      in_flight = u_vout_adc.pending.size() + u_aux_adc.pending.size() +
          g_iph_adc[0].u_adc.pending.size();
      rst_n = 1'b0;
      traffic = 1'b0;
      audit_strays(cycle + 1, cycle + 1000);
    end
  join
  path_check_on = 1'b0;
  $display("  reset in clock %0d with %0d conversions in flight", cycle, in_flight);
  check(in_flight > 0, "no conversion in flight at the reset");

  // No request and no APB response while the block is in reset
  held_errors = 0;
  for (int i = 0; i < 6; i++) begin
    #1;
    if (vout_req !== 1'b0 || iph_req !== '0 || aux_req !== 1'b0 || apb.pready !== 1'b0 ||
        fault !== 1'b0)
      held_errors++;
    if (i == 4) begin
      #300;
      rst_n = 1'b1;
      first = cycle + 2;
      release_code = quantize(vout_level, 0, 4095);
      audit_strays(u_vout_adc.stray_from, first);
    end
    if (i < 5) @(negedge clk);
  end
  check_eq(held_errors, 0, "clocks with a request, a response or fault_o in reset");

  // Read the Vout extremes with the setup phase in the first clock after reset
  apb.align_to(first);
  apb.transfer(1'b0, AddrTlmVoutMinmax, 32'h0, 4'h0, result);
  check(result.done && result.ready_at == first + 2, $sformatf(
        "TLM_VOUT_MINMAX read in the first clock after reset: ready in clock %0d (first %0d)",
        result.ready_at,
        first
        ));
  check_eq(result.rdata, 32'h0000_0FFF, "TLM_VOUT_MINMAX with no sample since reset");
  $display("  unrequested valids: Vout %0d, auxiliary %0d, current %0d, last in clock %0d",
           u_vout_adc.strays, u_aux_adc.strays, audit_iph_strays(), first);
  check(u_vout_adc.strays > 0 && u_aux_adc.strays > 0 && audit_iph_strays() > 0,
        "unrequested valids not driven on every converter");

  // Nothing that arrived unrequested shows up later
  clocks(60 * ClocksPerUs);
  apb.read(AddrTlmVoutMinmax, data);
  max_code = int'(data[27:16]);
  apb.read(AddrTlmItotMinmax, data);
  itot_max = int'($signed(data[29:16]));
  apb.read(AddrTlmVin, data);
  vin_code = int'(data[27:16]);
  $display(
      "  60 us after reset: Vout code %0d at release, largest %0d, total current %0d half codes, Vin code %0d",
      release_code, max_code, itot_max, vin_code);
  check(max_code <= release_code + 25, "Vout extreme above the output at release");
  check(itot_max < 1000, "total current extreme above 31 A with the gates off");
  check(vin_code <= 3150, "filtered Vin above 50.4 V at 48 V input");
  check_eq(fault_events.size(), 0, "fault events after reset");
  check_eq(fault, 0, "fault_o after reset");

  // Conversions after reset are taken and the loop regulates again
  regs_model_reset();
  observer_clear();
  for (int i = 0; i < 7; i++) write_config(config_index("CMP_B0_B0") + i, 32'(bank_codes[0][i]));
  write_config(config_index("CMP_VREF"), vref_code(VoutTarget));
  commit_and_wait("configuration after reset");
  apb.write(AddrCtrl, CtrlEn);
  ctrl_keep = CtrlEn;
  path_enable();
  clocks(1000 * ClocksPerUs);
  vout_window();
  clocks(100 * ClocksPerUs);
  vout_watch = 1'b0;
  $display("  after reset: Vout %.4f to %.4f V", vout_min, vout_max);
  check(vout_min > VoutTarget * 0.99 && vout_max < VoutTarget * 1.01,
        "Vout outside 1% after reset");
  loop_finish(1'b0, 1'b1);
  case_end();
endtask

// Interrupt bits that only these cases read
localparam int IrqPgoodFall = 5;
localparam int IrqTaintRun = 7;
localparam int IrqPhaseChange = 10;

// Master starts and fault_o edges, by the clock in which they are seen
bit     audit_watch = 1'b0;
longint audit_starts          [$];
longint audit_fault_rises     [$];
longint audit_fault_falls     [$];
longint audit_start_seen = -1;
logic   audit_fault_q = 1'b0;

always @(negedge clk) begin
  if (audit_watch) begin
    if (regs_master_start_at != audit_start_seen) audit_starts.push_back(regs_master_start_at);
    if (fault === 1'b1 && audit_fault_q !== 1'b1) audit_fault_rises.push_back(cycle);
    if (fault !== 1'b1 && audit_fault_q === 1'b1) audit_fault_falls.push_back(cycle);
  end
  audit_start_seen = regs_master_start_at;
  audit_fault_q = fault;
end

function automatic void audit_watch_start();
  audit_starts.delete();
  audit_fault_rises.delete();
  audit_fault_falls.delete();
  audit_watch = 1'b1;
endfunction

// Wait for power good of a fault_start converter
task automatic audit_wait_pgood();
  longint limit;
  limit = cycle + 200 * ClocksPerUs;
  while (pgood !== 1'b1 && cycle < limit) clocks(1);
  check_eq(pgood, 1, "power good before the injection");
endtask

// Check the oldest log entry and its timestamp against the first event
task automatic audit_log_check(fault_code_e code, int phase, fault_resp_e response);
  log_entry_t entries  [$];
  int         overflow;
  log_drain(entries, overflow);
  check_eq(overflow, 0, "LOG_STATUS.OVERFLOW");
  check_eq(entries.size(), 1, "log entries of one trip");
  if (entries.size() >= 1) begin
    check_eq(entries[0].entry, log_word(code, phase, response), "LOG_ENTRY of the trip");
    if (fault_events.size() >= 1)
      check_eq(entries[0].time_stamp, fault_events[0].starts - starts_at_reset,
               "LOG_TIME, master starts before the push");
  end
endtask

// Check the first event of a case
function automatic void audit_event_check(fault_code_e code, int phase, fault_resp_e response);
  foreach (fault_events[i])
  $display(
      "  event %0d: %s phase %0d %s in clock %0d",
      i,
      fault_events[i].code.name(),
      fault_events[i].phase,
      fault_events[i].response.name(),
      fault_events[i].at
  );
  check(fault_events.size() >= 1, "no fault event");
  if (fault_events.size() >= 1)
    check(
        fault_events[0].code == code && fault_events[0].phase == phase &&
            fault_events[0].response == response,
        $sformatf(
        "event %s phase %0d %s, expected %s phase %0d %s",
        fault_events[0].code.name(),
        fault_events[0].phase,
        fault_events[0].response.name(),
        code.name(),
        phase,
        response.name()
        ));
endfunction

// Cycle-by-cycle overcurrent with the phase-off response, on every phase in turn
task automatic audit_ocp_every_phase();
  longint         pin_fine;
  longint         safe_fine;
  int             gates_high;
  logic    [ 5:0] phase_bit;
  logic    [ 5:0] others;
  logic    [31:0] data;
  status_t        status;
  bit             ok;
  case_begin("audit_ocp_every_phase");
  for (int k = 0; k < 6; k++) begin
    phase_bit = 6'(1) << k;
    others = ~phase_bit;
    $display("  phase %0d: start with the phase-off response", k);
    fault_start();
    response_table[FaultOcp] = RespPhaseOff;
    write_responses();
    commit_and_wait("overcurrent phase-off");
    audit_wait_pgood();
    fault_baseline();

    // Trip and time the safe state from the last pin rise
    ocp_pulses(k, int'(flt_ocp_word[11:8]), $urandom_range(15, 0), pin_fine);
    check(pin_fine >= 0, $sformatf("phase %0d did not switch for the pin", k));
    safe_wait(phase_bit, pin_fine, 64, safe_fine, gates_high);
    safe_report($sformatf("phase %0d from the pin", k), pin_fine, safe_fine, gates_high, 0, 1'b1);

    // Read back after 100 us, so that any later event is seen too
    clocks(100 * ClocksPerUs);
    audit_event_check(FaultOcp, k, RespPhaseOff);
    check_eq(fault_events.size(), 1, "fault events after one phase-off");
    audit_log_check(FaultOcp, k, RespPhaseOff);
    apb.read(AddrIrqStatus, data);
    check_eq(data[IrqTrip], 1, "IRQ_STATUS.TRIP");
    check_eq(data[IrqWarn], 0, "IRQ_STATUS.WARN");
    check_eq(data[IrqPhaseChange], 1, "IRQ_STATUS.PHASE_CHANGE");
    check_eq(data[IrqPgoodFall], 1, "IRQ_STATUS.PGOOD_FALL");
    check_eq(irq, 1, "irq_o with every interrupt enabled");
    status_read(status);
    check_eq(fault, 0, "fault_o after a phase-off");
    check_eq(status.fault, 0, "STATUS.FAULT after a phase-off");
    check_eq(status.allowed, others, "STATUS.ALLOWED");
    check_eq(status.active, others, "STATUS.ACTIVE");
    check_eq(status.pgood, 0, "STATUS.PGOOD while the phase-off holds");
    check_eq(pgood, 0, "pgood_o while the phase-off holds");
    check(status.state == SeqRegulate, $sformatf(
          "state %s after a phase-off, expected SeqRegulate", status.state.name()));
    if (safe_fine >= 0) check_held(phase_bit, safe_fine, $sformatf("phase-off of phase %0d", k));
    wait_pulses(others, 3, 20 * ClocksPerUs, ok);
    check(ok, "phases without a kill stopped switching");
  end
  case_end();
endtask

// Everything that a hiccup shows at the pins and registers, from the trip to the restart
task automatic audit_hiccup_readback();
  longint         pin_fine;
  longint         safe_fine;
  longint         limit;
  longint         trip;
  longint         last_start;
  int             gates_high;
  int             hiccup_time;
  int             counted;
  logic    [31:0] data;
  status_t        status;
  bit             ok;
  case_begin("audit_hiccup_readback");
  hiccup_time = int'(flt_hiccup_word[15:0]);
  fault_start();
  response_table[FaultOvpFast] = RespHiccup;
  write_responses();
  commit_and_wait("fast overvoltage hiccup");
  audit_wait_pgood();
  fault_baseline();
  audit_watch_start();

  // Trip from the pin
  ovp_pin($urandom_range(15, 0), pin_fine);
  fork
    begin
      clocks(40);
      u_comparators.ovp_force = 1'b0;
    end
  join_none
  safe_wait(6'h3F, pin_fine, 64, safe_fine, gates_high);
  safe_report("hiccup from the pin", pin_fine, safe_fine, gates_high, 0, 1'b1);
  clocks(40);

  // Read back in the wait
  audit_event_check(FaultOvpFast, 0, RespHiccup);
  audit_log_check(FaultOvpFast, 0, RespHiccup);
  apb.read(AddrIrqStatus, data);
  check_eq(data[IrqTrip], 1, "IRQ_STATUS.TRIP");
  check_eq(data[IrqWarn], 0, "IRQ_STATUS.WARN");
  check_eq(data[IrqPgoodFall], 1, "IRQ_STATUS.PGOOD_FALL");
  check_eq(irq, 1, "irq_o with every interrupt enabled");
  status_read(status);
  check_eq(fault, 1, "fault_o in the hiccup wait");
  check_eq(status.fault, 1, "STATUS.FAULT in the hiccup wait");
  check_eq(status.pgood, 0, "STATUS.PGOOD in the hiccup wait");
  check_eq(pgood, 0, "pgood_o in the hiccup wait");
  check_eq(status.allowed, 6'h3F, "STATUS.ALLOWED in the hiccup wait");
  check(status.state == SeqHiccupWait, $sformatf(
        "state %s, expected SeqHiccupWait", status.state.name()));
  if (safe_fine >= 0) check_held(6'h3F, safe_fine, "hiccup wait");

  // The wait ends one clock after the hiccup_time-th master start after the trip clock
  limit = cycle + longint'(hiccup_time + 4) * 1250;
  while (fault === 1'b1 && cycle < limit) clocks(1);

  // Let the edge monitor record the clock of the fall
  clocks(3);
  trip = fault_events.size() > 0 ? fault_events[0].at - 2 : -1;
  last_start = -1;
  counted = 0;
  foreach (audit_starts[i])
    if (audit_starts[i] > trip && counted < hiccup_time) begin
      counted++;
      last_start = audit_starts[i];
    end
  $display(
      "  trip clock %0d, fault_o rose in clock %0d and fell in clock %0d, master start %0d of the wait in clock %0d",
      trip, audit_fault_rises.size() > 0 ? audit_fault_rises[0] : -1,
      audit_fault_falls.size() > 0 ? audit_fault_falls[0] : -1, counted, last_start);
  check_eq(audit_fault_rises.size(), 1, "rises of fault_o");
  check_eq(audit_fault_falls.size(), 1, "falls of fault_o");
  if (audit_fault_rises.size() > 0)
    check(audit_fault_rises[0] > trip && audit_fault_rises[0] <= trip + 3, $sformatf(
          "fault_o rose %0d clocks after the trip clock", audit_fault_rises[0] - trip));
  check_eq(counted, hiccup_time, "master starts seen in the wait");
  if (audit_fault_falls.size() > 0 && counted == hiccup_time)
    check(audit_fault_falls[0] > last_start && audit_fault_falls[0] <= last_start + 3, $sformatf(
          "fault_o fell %0d clocks after master start %0d of the wait",
          audit_fault_falls[0] - last_start,
          hiccup_time
          ));
  audit_watch = 1'b0;

  // Restart through soft start
  wait_pulses(6'h3F, 3, 400 * ClocksPerUs, ok);
  check(ok, "no restart after the hiccup wait");
  status_read(status);
  $display("  after the wait: state %s, fault_o %b, %0d events", status.state.name(), fault,
           fault_events.size());
  check(status.state inside {SeqSoftStart, SeqRegulate}, $sformatf(
        "state %s after the restart", status.state.name()));
  check_eq(status.fault, 0, "STATUS.FAULT after the restart");
  check_eq(fault, 0, "fault_o after the restart");
  check_eq(fault_events.size(), 1, "fault events besides the trip");
  case_end();
endtask

// Interrupt bits that come from their sources and not from the response table: every
// response is ignore, and no event, fault_o or kill may follow
task automatic audit_irq_sources();
  logic    [31:0] data;
  logic    [31:0] status_word;
  logic    [31:0] clear_bits;
  status_t        status;
  bit             ok;
  case_begin("audit_irq_sources");
  fault_start();
  audit_wait_pgood();
  fault_baseline();

  // Twelve Vout conversions dropped
  $display("  twelve Vout conversions dropped");
  u_vout_adc.inject_drop(12);
  clocks(4 * 1250);
  u_vout_adc.inject_drop(0);
  apb.read(AddrIrqStatus, data);
  check_eq(data[IrqAdcFault], 1, "IRQ_STATUS.ADC_FAULT after missing Vout conversions");
  check_eq(data[IrqTaintRun], 0, "IRQ_STATUS.TAINT_RUN after missing Vout conversions");
  check_eq(data[IrqCrcErr], 0, "IRQ_STATUS.CRC_ERR after missing Vout conversions");

  // A long tainted run
  $display("  every conversion tainted for 1,400 clocks");
  apb.write(AddrIrqStatusW1c, IrqAll);
  u_inverter.spike_permille = 1000;
  clocks(14 * 100);
  u_inverter.spike_permille = 0;
  clocks(100);
  apb.read(AddrIrqStatus, data);
  check_eq(data[IrqTaintRun], 1, "IRQ_STATUS.TAINT_RUN after a tainted run");
  check_eq(data[IrqCrcErr], 0, "IRQ_STATUS.CRC_ERR after a tainted run");

  // A CRC mismatch: CRC_EXPECT stays 0
  $display("  CRC checking on with CRC_EXPECT 0");
  apb.write(AddrIrqStatusW1c, IrqAll);
  apb.write(AddrCtrl, ctrl_keep | CtrlCrcEn);
  clocks(400);
  apb.read(AddrIrqStatus, data);
  apb.read(AddrStatus, status_word);
  check_eq(data[IrqCrcErr], 1, "IRQ_STATUS.CRC_ERR after a mismatch");
  check_eq(status_word[3], 1, "STATUS.CRC_ERR after a mismatch");

  // Nothing else may have followed from the ignore responses
  check_eq(fault_events.size(), 0, "fault events with every response ignore");
  check_eq(fault, 0, "fault_o with every response ignore");
  status_read(status);
  check_eq(status.fault, 0, "STATUS.FAULT with every response ignore");
  check_eq(status.allowed, 6'h3F, "STATUS.ALLOWED with every response ignore");
  wait_pulses(6'h3F, 3, 20 * ClocksPerUs, ok);
  check(ok, "phases stopped switching with every response ignore");

  // irq_o follows IRQ_ENABLE. With no event, WARN, TRIP and LOG_OVERFLOW stay clear.
  clear_bits = (32'(1) << IrqWarn) | (32'(1) << IrqTrip) | (32'(1) << 8);
  apb.write(AddrIrqEnable, clear_bits);
  clocks(3);
  apb.read(AddrIrqStatus, data);
  $display("  IRQ_STATUS 0x%03h with enable 0x%03h", data, clear_bits);
  check_eq(data & clear_bits, 0, "WARN, TRIP and LOG_OVERFLOW with no event");
  check_eq(irq, 0, "irq_o with only clear bits enabled");
  apb.write(AddrIrqEnable, 32'(1) << IrqCrcErr);
  clocks(3);
  check_eq(irq, 1, "irq_o with CRC_ERR enabled");
  apb.write(AddrIrqEnable, IrqAll);
  apb.write(AddrCtrl, ctrl_keep);
  case_end();
endtask

// A fault after a load step in soft start, from the fast comparator pin or from a run of Vout
// samples above the overvoltage threshold
task automatic audit_soft_start_fault(string name, bit sample);
  bit                 reached;
  longint             reference_fine;
  longint             faulting_valid;
  longint             safe_fine;
  longint             limit;
  int                 gates_high;
  int                 code;
  int                 run_length;
  logic        [31:0] ov_word;
  logic        [31:0] data;
  fault_code_e        source;
  fault_resp_e        applied;
  status_t            status;
  case_begin(name);
  $display("  enable at 48 V and %.0f A from 0 V", XientLoadStart);
  xient_enable(48.0, XientLoadStart);
  wait_state(SeqSoftStart, 200 * ClocksPerUs, reached);
  clocks(250 * ClocksPerUs);
  tb_plant_load(XientLoadHigh, XientStepSlew);
  clocks(20 * ClocksPerUs);
  status_read(status);
  $display("  20 us after a step to %.0f A in soft start: state %s, Vout %.4f V, %0d events",
           XientLoadHigh, status.state.name(), vout_volts, fault_events.size());
  check(status.state == SeqSoftStart, $sformatf(
        "state %s at the injection, expected SeqSoftStart", status.state.name()));
  check_eq(fault_events.size(), 0, "fault events before the injection");
  fault_baseline();
  source  = sample ? FaultOv : FaultOvpFast;
  applied = applied_response(source, response_table[source], 0, int'(flt_hiccup_word[19:16]));
  check(applied inside {RespHiccup, RespLatch}, "reset response of the source does not kill");

  // Inject
  if (sample) begin
    ov_word = config_words[config_index("FLT_OV")].reset;
    code = int'(ov_word[11:0]) + 100;
    run_length = int'(ov_word[15:12]);
    $display("  %s: code %0d for %0d untainted samples, response %s", source.name(), code,
             run_length, applied.name());
    audit_code_run(code, 1'b1, run_length, faulting_valid);
    check(faulting_valid >= 0, "no run of untainted samples completed");
    reference_fine = faulting_valid * FineSteps;
  end else begin
    $display("  %s pin, response %s", source.name(), applied.name());
    ovp_pin($urandom_range(15, 0), reference_fine);
    fork
      begin
        clocks(40);
        u_comparators.ovp_force = 1'b0;
      end
    join_none
  end
  safe_wait(6'h3F, reference_fine, 64, safe_fine, gates_high);
  safe_report($sformatf("%s after a step in soft start", source.name()), reference_fine, safe_fine,
              gates_high, 0, 1'b1);
  check(gates_high > 0, "no gate was on to be turned off");

  // Event, log, interrupt, fault_o and status
  limit = cycle + 200;
  while (fault_events.size() == 0 && cycle < limit) clocks(1);
  clocks(40);
  audit_event_check(source, 0, applied);
  audit_log_check(source, 0, applied);
  apb.read(AddrIrqStatus, data);
  check_eq(data[IrqTrip], 1, "IRQ_STATUS.TRIP");
  check_eq(irq, 1, "irq_o with every interrupt enabled");
  status_read(status);
  check_eq(status.fault, 1, "STATUS.FAULT");
  check_eq(fault, 1, "fault_o");
  check_eq(pgood, 0, "pgood_o after the trip");
  if (applied == RespLatch)
    check(status.state == SeqLatched, $sformatf("state %s, expected SeqLatched", status.state.name()
          ));
  else
    check(status.state == SeqHiccupWait, $sformatf(
          "state %s, expected SeqHiccupWait", status.state.name()));
  clocks(20 * ClocksPerUs);
  if (safe_fine >= 0) check_held(6'h3F, safe_fine, "20 us after the trip");
  xient_pgood_watch = 1'b0;
  case_end();
endtask

task automatic audit_soft_start_pin();
  audit_soft_start_fault("audit_soft_start_pin", 1'b0);
endtask

task automatic audit_soft_start_sample();
  audit_soft_start_fault("audit_soft_start_sample", 1'b1);
endtask

// Fast overvoltage pin 1 us into the third of three load steps 10 us apart, faster than the
// output recovers
task automatic audit_repeat_pin();
  bit             ok;
  longint         pin_fine;
  longint         safe_fine;
  longint         limit;
  longint         first_step;
  int             gates_high;
  logic    [31:0] data;
  status_t        status;
  case_begin("audit_repeat_pin");
  xient_start_up(48.0, ok);
  if (ok) begin
    check(response_table[FaultOvpFast] == RespLatch, "fast overvoltage response is not latch");
    fault_baseline();
    xient_comp_check = 1'b0;
    first_step = cycle;
    tb_plant_load(XientLoadHigh, XientStepSlew);
    clocks(10 * ClocksPerUs);
    tb_plant_load(XientLoadLow, XientStepSlew);
    clocks(10 * ClocksPerUs);
    tb_plant_load(XientLoadHigh, XientStepSlew);
    clocks(ClocksPerUs);
    $display("  1 us into the third step: Vout %.4f V, transient %s, %0d events", vout_volts,
             xient_active_q ? "active" : "idle", fault_events.size());
    foreach (xient_entries[i])
    if (xient_entries[i] >= first_step)
      $display(
          "    entry in clock %0d, %0d clocks after the first step",
          xient_entries[i],
          xient_entries[i] - first_step
      );
    check_eq(fault_events.size(), 0, "fault events before the pin");

    // Pin and safe state
    ovp_pin($urandom_range(15, 0), pin_fine);
    safe_wait(6'h3F, pin_fine, 64, safe_fine, gates_high);
    safe_report("fast overvoltage in repeated steps", pin_fine, safe_fine, gates_high, 0, 1'b1);
    check(gates_high > 0, "no gate was on to be turned off");
    clocks(20);
    u_comparators.ovp_force = 1'b0;
    check(u_dut.u_transient.ctrl_o.active !== 1'b1,
          "transient still active 20 clocks after the trip");
    limit = cycle + 100;
    while (fault_events.size() == 0 && cycle < limit) clocks(1);
    clocks(40);
    audit_event_check(FaultOvpFast, 0, RespLatch);
    audit_log_check(FaultOvpFast, 0, RespLatch);
    apb.read(AddrIrqStatus, data);
    check_eq(data[IrqTrip], 1, "IRQ_STATUS.TRIP");
    status_read(status);
    check_eq(fault, 1, "fault_o latched");
    check_eq(status.fault, 1, "STATUS.FAULT latched");
    check_eq(pgood, 0, "pgood_o after the trip");
    check(status.state == SeqLatched, $sformatf("state %s, expected SeqLatched", status.state.name()
          ));
    tb_plant_load(0.0, 0.0);
    clocks(20 * ClocksPerUs);
    if (safe_fine >= 0) check_held(6'h3F, safe_fine, "latch after 20 us");
  end
  xient_pgood_watch = 1'b0;
  case_end();
endtask

// A per-phase source with the phase-off response, on every phase in turn, injected as the
// fault table does it
task automatic audit_every_phase(string name, fault_code_e code);
  fault_row_t        row;
  longint            reference_fine;
  longint            safe_fine;
  longint            limit;
  int                gates_high;
  bit                budget;
  logic       [ 5:0] phase_bit;
  logic       [ 5:0] others;
  logic       [31:0] data;
  status_t           status;
  bit                ok;
  case_begin(name);
  for (int k = 0; k < 6; k++) begin
    phase_bit = 6'(1) << k;
    others = ~phase_bit;
    $display("  phase %0d: start with the phase-off response of %s", k, code.name());
    fault_start();
    response_table[code] = RespPhaseOff;
    write_responses();
    commit_and_wait("phase-off response");
    audit_wait_pgood();
    fault_baseline();

    // Inject and wait for the trip
    row = '{code, k, RespPhaseOff};
    fault_inject(row, reference_fine, budget);
    limit = cycle + trip_window(code);
    while (fault_events.size() == 0 && cycle < limit) clocks(1);
    safe_wait(phase_bit, reference_fine, trip_window(code), safe_fine, gates_high);
    safe_report($sformatf("phase %0d from the injection", k), reference_fine, safe_fine, gates_high,
                0, 1'b0);
    if (code == FaultAdcIph) iph_drop(k, 0);

    // Read back after 100 us
    clocks(100 * ClocksPerUs);
    audit_event_check(code, k, RespPhaseOff);
    check_eq(fault_events.size(), 1, "fault events after one phase-off");
    audit_log_check(code, k, RespPhaseOff);
    apb.read(AddrIrqStatus, data);
    check_eq(data[IrqTrip], 1, "IRQ_STATUS.TRIP");
    check_eq(data[IrqPhaseChange], 1, "IRQ_STATUS.PHASE_CHANGE");
    if (code == FaultAdcIph) check_eq(data[IrqAdcFault], 1, "IRQ_STATUS.ADC_FAULT");
    check_eq(irq, 1, "irq_o with every interrupt enabled");
    status_read(status);
    check_eq(fault, 0, "fault_o after a phase-off");
    check_eq(status.fault, 0, "STATUS.FAULT after a phase-off");
    check_eq(status.allowed, others, "STATUS.ALLOWED");
    check_eq(status.active, others, "STATUS.ACTIVE");
    check_eq(pgood, 0, "pgood_o while the phase-off holds");
    if (safe_fine >= 0) check_held(phase_bit, safe_fine, $sformatf("phase-off of phase %0d", k));
    wait_pulses(others, 3, 20 * ClocksPerUs, ok);
    check(ok, "phases without a kill stopped switching");
  end
  case_end();
endtask

task automatic audit_adciph_every_phase();
  audit_every_phase("audit_adciph_every_phase", FaultAdcIph);
endtask

task automatic audit_sat_every_phase();
  audit_every_phase("audit_sat_every_phase", FaultSat);
endtask

// The load ramp through every phase count with 2 LSB rms of noise on every current conversion:
// still five count changes each way and one reversal
task automatic audit_load_ramp_noise();
  phase_ramp_counts("audit_load_ramp_noise", 2.0);
endtask

// Twelve back-to-back commits with CRC checking on in closed loop: no event and, as in every
// fault-free case, no missed update
task automatic audit_commit_missed();
  logic [31:0] data;
  case_begin("audit_commit_missed");
  loop_start(LoadNominal);
  apb.write(AddrIrqEnable, IrqAll);
  clocks(settle_us * ClocksPerUs);
  fault_baseline();
  write_crc_expect(config_crc(shadow_words));
  commit_and_wait("CRC of the set", CtrlCrcEn);
  ctrl_keep = CtrlEn | CtrlCrcEn;
  for (int n = 0; n < 12; n++) begin
    write_config(config_index("TLM_CTRL"), 32'(4 + n % 3));
    write_crc_expect(config_crc(shadow_words));
    commit_and_wait($sformatf("commit %0d with CRC checking", n));
  end
  clocks(400);
  $display("  12 commits with CRC checking: %0d fault events, %0d update points, %0d missed",
           fault_events.size(), dpwm_updates, dpwm_missed);
  check_eq(fault_events.size(), 0, "fault events over back-to-back commits");
  apb.read(AddrIrqStatus, data);
  check_eq(data[IrqCrcErr], 0, "IRQ_STATUS.CRC_ERR over back-to-back commits");
  check_eq(data[IrqMissedUpdate], 0, "IRQ_STATUS.MISSED_UPDATE over back-to-back commits");
  loop_finish();
  ctrl_keep = CtrlEn;
  apb.write(AddrCtrl, ctrl_keep);
  case_end();
endtask

// phase_fault_excluded with the Vout ADC fault at its reset response: the stuck rule must not
// trip on the regulated output after the phase-off
task automatic audit_fault_excluded_reset();
  phase_fault_excluded_run("audit_fault_excluded_reset", 1'b0);
endtask
