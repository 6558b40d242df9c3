// Protection and reset audit cases

task automatic test_audit();
  run_case("audit_xient_ov_sample");
  run_case("audit_xient_uv_sample");
  run_case("audit_reset_adc");
endtask

`TB_CASE_PROCESS(audit_xient_ov_sample)
`TB_CASE_PROCESS(audit_xient_uv_sample)
`TB_CASE_PROCESS(audit_reset_adc)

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
