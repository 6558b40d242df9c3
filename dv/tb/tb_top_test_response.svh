// Response table and safe-state audit cases

localparam int RespHistory = 4096;
localparam longint RespPeriod = 1200;
localparam longint RespFirstStart = 3;
localparam logic [31:0] RespIrqWarnTrip = 32'h0000_0003;
localparam int IrqTransient = 9;
localparam int IrqLogOverflow = 8;

// After a truncation the low side waits for its scheduled turn-on, the scheduled high-side
// fall plus the fall dead time, so a faulting phase has no gate on when its kill is due. The
// overcurrent rows therefore raise each pin four clocks before the scheduled fall, with the fall
// dead time at its minimum, which puts the low side on in clock 5 for the kill to turn off.
localparam int RespDeadFall = 16;
localparam longint RespPinLead = 4;
localparam logic [31:0] RespPwmDead = 32'h0010_0060;

// Load of the closed-loop overcurrent: above the six cycle-by-cycle limits of 18 A together
localparam real RespOverload = 130.0;

// Clocks from the pin or the faulting valid to the first clock with the gates low, and to the
// rise of irq_o, as the interface and fault documents count them
localparam longint RespOcpGateClock = 6;
localparam longint RespGateClock = 5;
localparam longint RespOcpIrqClock = 8;
localparam longint RespIrqClock = 7;

// Gate ports of every clock: hs, ls, hs_fine and ls_fine of phase k in bits 10k + 9 to 10k
logic   [59:0] resp_gate_hist              [RespHistory];

// Other phases against the same clock one period earlier
bit            resp_periodic_on = 1'b0;
logic   [ 5:0] resp_periodic_mask = '0;
longint        resp_periodic_clocks = 0;
longint        resp_periodic_errors = 0;
longint        resp_periodic_first = -1;
int            resp_periodic_phase = -1;

// Killed phases that must stay in the safe state
bit            resp_hold_on = 1'b0;
bit            resp_hold_to_restart = 1'b0;
logic   [ 5:0] resp_hold_mask = '0;
longint        resp_hold_errors = 0;
longint        resp_hold_first = -1;

// Port edges while a case watches
bit            resp_watch = 1'b0;
longint        resp_irq_rise = -1;
longint        resp_fault_rises = 0;
longint        resp_fault_falls = 0;
longint        resp_fault_first = -1;
longint        resp_ocp_rises              [          6] [$];
longint        resp_ovp_rises              [          $];
longint        resp_ovp_falls              [          $];
longint        resp_strobe_high            [          $];
logic          resp_irq_q = 1'b0;
logic          resp_fault_q = 1'b0;
logic   [ 5:0] resp_ocp_q = '0;
logic          resp_ovp_q = 1'b0;

always @(negedge clk) begin
  logic [59:0] word;
  logic [59:0] earlier;
  for (int k = 0; k < 6; k++) word[10*k+:10] = {hs[k], ls[k], hs_fine[k], ls_fine[k]};
  resp_gate_hist[int'(cycle%RespHistory)] = word;

  // Compare with one period earlier
  if (resp_periodic_on && cycle >= RespPeriod) begin
    earlier = resp_gate_hist[int'((cycle-RespPeriod)%RespHistory)];
    resp_periodic_clocks++;
    for (int k = 0; k < 6; k++) begin
      if (resp_periodic_mask[k] && word[10*k+:10] !== earlier[10*k+:10]) begin
        resp_periodic_errors++;
        if (resp_periodic_first < 0) begin
          resp_periodic_first = cycle;
          resp_periodic_phase = k;
        end
      end
    end
  end

  // Hold the killed gates, up to the end of a hiccup wait where asked
  if (resp_hold_on && resp_hold_to_restart && fault !== 1'b1) resp_hold_on = 1'b0;
  if (resp_hold_on) begin
    for (int k = 0; k < 6; k++) begin
      if (resp_hold_mask[k] && (hs[k] !== 1'b0 || ls[k] !== 1'b0)) begin
        resp_hold_errors++;
        if (resp_hold_first < 0) resp_hold_first = cycle;
      end
    end
  end

  // Record the edges of irq_o, fault_o, the comparators and the strobe
  if (resp_watch) begin
    if (irq === 1'b1 && resp_irq_q !== 1'b1 && resp_irq_rise < 0) resp_irq_rise = cycle;
    if (fault === 1'b1 && resp_fault_q !== 1'b1) begin
      resp_fault_rises++;
      if (resp_fault_first < 0) resp_fault_first = cycle;
    end
    if (fault !== 1'b1 && resp_fault_q === 1'b1) resp_fault_falls++;
    for (int k = 0; k < 6; k++)
    if (ocp_cmp[k] === 1'b1 && resp_ocp_q[k] !== 1'b1) resp_ocp_rises[k].push_back(cycle);
    if (ovp_cmp === 1'b1 && resp_ovp_q !== 1'b1) resp_ovp_rises.push_back(cycle);
    if (ovp_cmp !== 1'b1 && resp_ovp_q === 1'b1) resp_ovp_falls.push_back(cycle);
  end
  resp_irq_q   = irq;
  resp_fault_q = fault;
  resp_ocp_q   = ocp_cmp;
  resp_ovp_q   = ovp_cmp;
end

// Raise the overcurrent pin of a phase in a number of consecutive periods, each RespPinLead
// clocks before the scheduled fall of the high side, and return the fine time of the last rise.
// The scheduled falls repeat every period from the last pulse that ended on its own.
task automatic resp_ocp_pulses(int phase, int count, int fine, output longint last_fine);
  longint limit;
  longint fall_clock;
  last_fine = -1;
  limit = cycle + 4 * RespPeriod;
  while (hs[phase] !== 1'b1 && cycle < limit) @(negedge clk);
  while (hs[phase] === 1'b1 && cycle < limit) @(negedge clk);
  if (cycle >= limit) return;
  fall_clock = cycle;
  for (int n = 1; n <= count; n++) begin
    longint pin_clock;
    pin_clock = fall_clock + longint'(n) * RespPeriod - RespPinLead;
    while (cycle < pin_clock - 1) @(negedge clk);
    @(posedge clk);
    #(fine * 2084 / 16 + 1);
    u_comparators.ocp_force[phase] = 1'b1;
    check_eq(cycle, pin_clock, "clock of the overcurrent pin");
    last_fine = pin_clock * FineSteps + fine;
    check(hs[phase] === 1'b1, $sformatf(
          "phase %0d high side off at the pin in clock %0d", phase, pin_clock));
    repeat (RespPinLead + 3) @(posedge clk);
    u_comparators.ocp_force[phase] = 1'b0;
  end
endtask

// Record the strobe at the edge that the first synchronizer flop samples, because the plant
// sets it at the falling edge
always @(posedge clk) if (resp_watch && inv_strobe === 1'b1) resp_strobe_high.push_back(cycle);

// Begin a case of this file. The sequencer expectation FSM is left enabled by the cases that
// start through its own start-up, and these cases neither restart nor follow it, so it is
// turned off before the reset.
function automatic void resp_case_begin(string name);
  case_begin(name);
  u_seq_expect.enabled = 1'b0;
  resp_monitors_clear();
endfunction

// Clear every monitor of a case
function automatic void resp_monitors_clear();
  resp_periodic_on = 1'b0;
  resp_hold_on = 1'b0;
  resp_hold_to_restart = 1'b0;
  resp_watch = 1'b0;
  resp_hold_errors = 0;
  resp_hold_first = -1;
  resp_irq_rise = -1;
  resp_fault_rises = 0;
  resp_fault_falls = 0;
  resp_fault_first = -1;
  foreach (resp_ocp_rises[k]) resp_ocp_rises[k].delete();
  resp_ovp_rises.delete();
  resp_ovp_falls.delete();
  resp_strobe_high.delete();
endfunction

// Start recording port edges
function automatic void resp_watch_begin();
  resp_monitors_clear();
  resp_irq_q   = irq;
  resp_fault_q = fault;
  resp_ocp_q   = ocp_cmp;
  resp_ovp_q   = ovp_cmp;
  resp_watch   = 1'b1;
endfunction

// Start the comparison with the previous period for a mask
function automatic void resp_periodic_begin(logic [5:0] mask);
  resp_periodic_mask = mask;
  resp_periodic_clocks = 0;
  resp_periodic_errors = 0;
  resp_periodic_first = -1;
  resp_periodic_phase = -1;
  resp_periodic_on = mask != '0;
endfunction

// Gate and fine code of phase k in a recorded clock
function automatic logic [9:0] resp_gates(longint clock, int k);
  logic [59:0] word;
  word = resp_gate_hist[int'(clock%RespHistory)];
  return word[10*k+:10];
endfunction

// Gates of a mask that are high in a recorded clock
function automatic int resp_gates_high(logic [5:0] mask, longint clock);
  int count;
  count = 0;
  for (int k = 0; k < 6; k++) begin
    logic [9:0] gates;
    if (!mask[k]) continue;
    gates = resp_gates(clock, k);
    count += int'(gates[9]) + int'(gates[8]);
  end
  return count;
endfunction

// Fine time of the last gate fall of a mask in a window of recorded clocks, after which every
// gate of the mask is low up to the end of the window. A gate high in clock c falls at
// 16 (c + 1) plus the code it holds in clock c, which a kill freezes. Returns -1 when no gate of
// the mask was high in the window.
function automatic longint resp_safe_fine(logic [5:0] mask, longint from_clock, longint to_clock);
  longint safe;
  safe = -1;
  if (to_clock - from_clock >= RespHistory) from_clock = to_clock - RespHistory + 1;
  for (longint c = to_clock; c >= from_clock && safe < 0; c--) begin
    for (int k = 0; k < 6; k++) begin
      logic   [9:0] gates;
      longint       fall;
      if (!mask[k]) continue;
      gates = resp_gates(c, k);
      if (gates[9]) begin
        fall = (c + 1) * FineSteps + longint'(gates[7:4]);
        if (fall > safe) safe = fall;
      end
      if (gates[8]) begin
        fall = (c + 1) * FineSteps + longint'(gates[3:0]);
        if (fall > safe) safe = fall;
      end
    end
  end
  return safe;
endfunction

// Master starts in the clocks before a clock, from the timebase rule of the DPWM document:
// the first in clock 1 of the block, which leaves reset two clocks after rst_ni rises, then
// one every 1,200 clocks while the period and dither keep their reset values
function automatic longint resp_first_start();
  return reset_release + RespFirstStart;
endfunction

function automatic longint resp_starts_before(longint clock);
  if (clock - 1 < resp_first_start()) return 0;
  return (clock - 1 - resp_first_start()) / RespPeriod + 1;
endfunction

// Check the oldest log entry and its timestamp for an event seen in a clock
task automatic resp_log_check(fault_code_e code, int phase, fault_resp_e response,
                              longint event_clock);
  log_entry_t entries  [$];
  int         overflow;
  longint     expected;
  log_drain(entries, overflow);
  check_eq(overflow, 0, "LOG_STATUS.OVERFLOW");
  if (response == RespIgnore) begin
    check_eq(entries.size(), 0, "log entries of an ignored fault");
    return;
  end
  check_eq(entries.size(), 1, "log entries of one trip");
  if (entries.size() < 1) return;
  check_eq(entries[0].entry, log_word(code, phase, response), "LOG_ENTRY of the trip");
  expected = resp_starts_before(event_clock);
  $display("  log entry %08h, time %0d, event in clock %0d, %0d master starts before it",
           entries[0].entry, entries[0].time_stamp, event_clock, expected);
  check_eq(entries[0].time_stamp, expected, "LOG_TIME, master starts before the event clock");
endtask

// Check that the register observer sees master starts where the timebase rule puts them, as
// the log timestamps above depend on it
function automatic void resp_timebase_check();
  if (regs_master_start_at < 0) return;
  check(
      regs_master_start_at >= resp_first_start() &&
        (regs_master_start_at - resp_first_start()) % RespPeriod == 0,
      $sformatf(
      "master start in clock %0d, the timebase rule gives clock %0d plus a multiple of %0d",
      regs_master_start_at,
      resp_first_start(),
      RespPeriod
      ));
endfunction

// Rows of the response table with every phase and register checked
fault_row_t resp_rows[$];
fault_row_t resp_row;

// Every source with every response that applies, the per-phase sources on rotating phases and
// the overcurrent phase-off on all six
function automatic void resp_rows_build();
  fault_resp_e responses[5] = '{RespIgnore, RespWarn, RespPhaseOff, RespHiccup, RespLatch};
  resp_rows.delete();
  for (int c = 0; c < NumFaultCodes; c++) begin
    fault_code_e code;
    code = fault_code_e'(c);
    foreach (responses[r]) begin
      if (responses[r] == RespPhaseOff && !per_phase(code)) continue;
      if (code == FaultOcp && responses[r] == RespPhaseOff) begin
        for (int k = 0; k < 6; k++) resp_rows.push_back('{code, k, RespPhaseOff});
      end else begin
        resp_rows.push_back('{code, per_phase(code) ? (c + 1 + r) % 6 : 0, responses[r]});
      end
    end
  end
endfunction

function automatic string resp_row_name(fault_row_t row);
  string code_name;
  string response_name;
  string name;
  code_name = row.code.name();
  response_name = row.response.name();
  name = $sformatf(
      "audit_resp_%s_%s",
      code_name.substr(
          5, code_name.len() - 1
      ).tolower(),
      response_name.substr(
          4, response_name.len() - 1
      ).tolower()
  );
  if (per_phase(row.code)) name = $sformatf("%s_p%0d", name, row.phase);
  return name;
endfunction

// Rows whose stimulus moves the Vout samples, so power good may fall without a kill
function automatic bit resp_moves_vout(fault_code_e code);
  return code inside {FaultOv, FaultUv, FaultAdcVout, FaultTaintRun};
endfunction

task automatic resp_row_case();
  fault_row_t         row;
  fault_resp_e        applied;
  logic        [ 5:0] killed;
  logic        [ 5:0] others;
  logic        [ 5:0] allowed;
  longint             reference_fine;
  longint             reference_clock;
  longint             injected_at;
  longint             event_clock;
  longint             safe_fine;
  longint             limit;
  longint             window_end;
  longint             gate_clock;
  longint             irq_clock;
  int                 gates_high;
  bit                 budget;
  bit                 ok;
  logic        [31:0] data;
  logic        [31:0] status_word;
  status_t            status;
  string              name;
  row  = resp_row;
  name = resp_row_name(row);
  resp_case_begin(name);
  applied = applied_response(row.code, row.response, 0, int'(flt_hiccup_word[19:16]));
  killed = applied inside {RespHiccup, RespLatch} ? 6'h3F :
      applied == RespPhaseOff ? 6'(1) << row.phase : 6'h00;
  others = ~killed;
  if (row.code == FaultOcp) others[row.phase] = 1'b0;
  allowed = applied == RespPhaseOff ? ~(6'(1) << row.phase) : 6'h3F;
  gate_clock = row.code == FaultOcp ? RespOcpGateClock : RespGateClock;
  irq_clock = row.code == FaultOcp ? RespOcpIrqClock : RespIrqClock;
  $display("  %s phase %0d with table value %s: applied %s, killed %06b, unchanged %06b",
           row.code.name(), row.phase, row.response.name(), applied.name(), killed, others);

  // Start, with the shortest fall dead time in the overcurrent rows
  fault_start();
  if (row.code == FaultOcp) begin
    u_gates.dead_fall = RespDeadFall;
    write_config(config_index("PWM_DEAD"), RespPwmDead);
  end
  response_table[row.code] = row.response;
  write_responses();
  commit_and_wait("response of the row");
  audit_wait_pgood();
  clocks(2 * RespPeriod);

  // The other-phase check needs a waveform that repeats every period before the injection
  resp_periodic_begin(6'h3F);
  clocks(RespPeriod + 64);
  resp_periodic_on = 1'b0;
  $display("  before the injection: %0d of %0d clocks differ from the period before",
           resp_periodic_errors, resp_periodic_clocks);
  check_eq(resp_periodic_errors, 0,
           "gate clocks that differ from the period before, before the injection");
  status_read(status);
  check(status.state == SeqRegulate && status.pgood, $sformatf(
        "state %s, power good %0b before the injection", status.state.name(), status.pgood));
  resp_timebase_check();

  // Inject with WARN and TRIP enabled, so that irq_o times the event
  fault_baseline();
  apb.write(AddrIrqEnable, RespIrqWarnTrip);
  clocks(4);
  resp_watch_begin();
  resp_periodic_begin(others);
  injected_at = cycle;
  if (row.code == FaultOcp) begin
    resp_ocp_pulses(row.phase, int'(flt_ocp_word[11:8]), $urandom_range(15, 0), reference_fine);
    check(reference_fine >= 0, $sformatf("phase %0d did not switch for the pins", row.phase));
    budget = 1'b1;
  end else begin
    fault_inject(row, reference_fine, budget);
  end
  reference_clock = reference_fine / FineSteps;

  // Wait for the event
  limit = cycle + trip_window(row.code) + 64;
  while (resp_irq_rise < 0 && cycle < limit) clocks(1);
  if (applied == RespIgnore) begin
    check(resp_irq_rise < 0, "irq_o rose for an ignored fault");
    event_clock = -1;
    window_end  = cycle;
  end else begin
    check(resp_irq_rise >= 0, "irq_o did not rise for the event");
    event_clock = resp_irq_rise >= 0 ? resp_irq_rise - 2 : cycle;
    window_end  = event_clock;
    $display("  irq_o rose in clock %0d, so the event is in clock %0d", resp_irq_rise, event_clock);
    if (budget && resp_irq_rise >= 0)
      check_eq(resp_irq_rise - reference_clock, irq_clock,
               "clocks from the pin or faulting valid to the rise of irq_o");
  end

  // Safe state of the killed phases from the port history
  if (killed != '0) begin
    longint from_clock;
    while (cycle < window_end + 64) clocks(1);
    from_clock = budget ? reference_clock : injected_at;
    safe_fine  = resp_safe_fine(killed, from_clock, cycle - 1);
    if (budget) begin
      gates_high = resp_gates_high(killed, reference_clock + gate_clock - 1);
      $display("  %0d gates of the killed phases on in clock %0d after the reference", gates_high,
               gate_clock - 1);
      check(gates_high > 0, "no killed gate was on when the kill was due, so nothing was timed");
      safe_report(name, reference_fine, safe_fine, gates_high, 0, 1'b1);
      if (safe_fine >= 0)
        check_eq(safe_fine / FineSteps - 1 - reference_clock, gate_clock - 1,
                 "last clock with a killed gate on, counted from the pin or faulting valid");
    end else if (safe_fine >= 0) begin
      $display("  safe state at fine time %0d, %0d clocks after the injection began%s", safe_fine,
               safe_fine / FineSteps - injected_at, event_clock >= 0 ? $sformatf
               (" and %0d clocks before the event", event_clock - safe_fine / FineSteps) : "");
    end
    check(safe_fine >= 0, "no killed gate was on after the injection began");
    if (safe_fine >= 0 && event_clock >= 0)
      check(safe_fine < (event_clock + 1) * FineSteps, $sformatf(
            "killed gates low at fine time %0d, after the event clock %0d", safe_fine, event_clock
            ));
    resp_hold_mask = killed;
    resp_hold_to_restart = applied == RespHiccup;
    resp_hold_on = 1'b1;
  end

  // Other phases through the trip and 300 clocks past it
  while (cycle < window_end + 300) clocks(1);
  resp_periodic_on = 1'b0;
  if (others != '0) begin
    $display("  unchanged phases: %0d of %0d clocks differ from the period before%s",
             resp_periodic_errors, resp_periodic_clocks, resp_periodic_first >= 0 ? $sformatf
             (", first phase %0d in clock %0d", resp_periodic_phase, resp_periodic_first) : "");
    check_eq(resp_periodic_errors, 0, "gate clocks of the other phases changed by the fault");
  end

  // Interrupt status with WARN and TRIP enabled
  apb.read(AddrIrqStatus, data);
  $display("  IRQ_STATUS %03h", data[11:0]);
  check_eq(data[IrqWarn], applied == RespWarn, "IRQ_STATUS.WARN");
  check_eq(data[IrqTrip], applied inside {RespPhaseOff, RespHiccup, RespLatch}, "IRQ_STATUS.TRIP");
  check_eq(data[IrqLogOverflow], 0, "IRQ_STATUS.LOG_OVERFLOW");
  check_eq(data[IrqTransient], 0, "IRQ_STATUS.TRANSIENT");
  check_eq(data[IrqPhaseChange], applied == RespPhaseOff, "IRQ_STATUS.PHASE_CHANGE");
  check_eq(data[IrqCrcErr], row.code == FaultCrc, "IRQ_STATUS.CRC_ERR");
  if (row.code inside {FaultAdcVout, FaultAdcIph, FaultAdcAux})
    check_eq(data[IrqAdcFault], 1, "IRQ_STATUS.ADC_FAULT");
  if (row.code == FaultTaintRun) check_eq(data[IrqTaintRun], 1, "IRQ_STATUS.TAINT_RUN");
  if (killed != '0) check_eq(data[IrqPgoodFall], 1, "IRQ_STATUS.PGOOD_FALL");
  else if (!resp_moves_vout(row.code)) check_eq(data[IrqPgoodFall], 0, "IRQ_STATUS.PGOOD_FALL");
  if (killed == '0) check_eq(data[IrqMissedUpdate], 0, "IRQ_STATUS.MISSED_UPDATE");
  check_eq(irq, (data & RespIrqWarnTrip) != 0, "irq_o with WARN and TRIP enabled");
  apb.write(AddrIrqEnable, IrqAll);
  clocks(3);
  apb.read(AddrIrqStatus, data);
  check_eq(irq, (data & IrqAll) != 0, "irq_o with every interrupt enabled");

  // Log, STATUS and fault_o
  resp_log_check(row.code, per_phase(row.code) ? row.phase : 0, applied, event_clock);
  apb.read(AddrStatus, status_word);
  status_read(status);
  check_eq(status.allowed, allowed, "STATUS.ALLOWED");
  check_eq(status.active, allowed, "STATUS.ACTIVE");
  check_eq(status_word[3], row.code == FaultCrc, "STATUS.CRC_ERR");
  if (applied inside {RespHiccup, RespLatch}) begin
    check_eq(status.fault, 1, "STATUS.FAULT");
    check_eq(fault, 1, "fault_o");
    check_eq(resp_fault_rises, 1, "rises of fault_o");
    check_eq(status.pgood, 0, "STATUS.PGOOD");
    check(status.state == (applied == RespLatch ? SeqLatched : SeqHiccupWait), $sformatf(
          "state %s after the %s", status.state.name(), applied.name()));
  end else begin
    check_eq(status.fault, 0, "STATUS.FAULT");
    check_eq(resp_fault_rises, 0, "rises of fault_o");
    check(status.state == SeqRegulate, $sformatf(
          "state %s, expected SeqRegulate", status.state.name()));
    if (applied == RespPhaseOff) check_eq(status.pgood, 0, "STATUS.PGOOD while the phase is off");
    else if (!resp_moves_vout(row.code)) check_eq(status.pgood, 1, "STATUS.PGOOD");
  end

  // Hold the response for 20 us, a hiccup up to the end of its wait
  limit = cycle + 20 * ClocksPerUs;
  while (cycle < limit && !(applied == RespHiccup && fault !== 1'b1)) clocks(1);
  if (applied == RespLatch) check_eq(fault, 1, "fault_o held by the latch after 20 us");
  if (applied != RespHiccup) check_eq(resp_fault_falls, 0, "falls of fault_o");
  if (killed != '0) begin
    if (resp_hold_errors > 0)
      error($sformatf(
            "killed gate on again in clock %0d, %0d gate clocks in all",
            resp_hold_first,
            resp_hold_errors
            ));
    resp_hold_on = 1'b0;
  end
  if (applied inside {RespIgnore, RespWarn, RespPhaseOff}) begin
    logic [5:0] running;
    running = ~killed;
    wait_pulses(running, 3, 20 * ClocksPerUs, ok);
    check(ok, "phases without a kill stopped switching");
    status_read(status);
    check_eq(status.allowed, allowed, "STATUS.ALLOWED 20 us later");
    check_eq(resp_fault_rises, 0, "rises of fault_o 20 us later");
  end
  resp_monitors_clear();
  case_end();
endtask

`TB_CASE_PROCESS(resp_row_case)

// Real overcurrent: a load above the six limits in closed loop, timed from the comparator pin
// that completes the run of limited periods
task automatic audit_plant_ocp();
  bit          reached;
  longint      limit;
  longint      event_clock;
  longint      expected_pin;
  longint      pin_clock;
  longint      reference_clock;
  longint      safe_fine;
  int          gates_high;
  int          phase;
  log_entry_t  entries         [$];
  int          overflow;
  fault_code_e code;
  fault_resp_e response;
  status_t     status;
  resp_case_begin("audit_plant_ocp");
  code = FaultTaintRun;
  response = RespIgnore;
  loop_start(LoadNominal, 20, 1'b0);
  wait_state(SeqRegulate, 1000 * ClocksPerUs, reached);
  check(reached, "no regulation within 1 ms of the enable");
  clocks(200 * ClocksPerUs);
  tb_plant_spikes(0.0, 0.0, 0.0, 0.0);
  u_inverter.spike_permille = 0;
  reset_responses();
  fault_baseline();
  apb.write(AddrIrqEnable, RespIrqWarnTrip);
  clocks(4);
  resp_watch_begin();
  path_check_on = 1'b0;
  $display("  load from %.1f A to %.1f A at %.0f A/us in clock %0d", LoadNominal, RespOverload,
           XientStepSlew, cycle);
  tb_plant_load(RespOverload, XientStepSlew);
  limit = cycle + 200 * ClocksPerUs;
  while (resp_irq_rise < 0 && cycle < limit) clocks(1);
  check(resp_irq_rise >= 0, "no event within 200 us of the overload");
  if (resp_irq_rise >= 0) begin
    event_clock = resp_irq_rise - 2;
    clocks(64);
    safe_fine = resp_safe_fine(6'h3F, event_clock - 64, cycle - 1);

    // The first entry names the phase whose pin started the fault
    log_drain(entries, overflow);
    check(entries.size() >= 1, "fault log empty");
    phase = -1;
    if (entries.size() >= 1) begin
      code = fault_code_e'(entries[0].entry[3:0]);
      phase = int'(entries[0].entry[10:8]);
      response = fault_resp_e'(entries[0].entry[14:12]);
      $display("  first entry %s phase %0d %s, time %0d", code.name(), phase, response.name(),
               entries[0].time_stamp);
      check(code == FaultOcp && response == RespHiccup, $sformatf(
            "first entry %s %s, expected FaultOcp RespHiccup", code.name(), response.name()));
      check_eq(entries[0].time_stamp, resp_starts_before(event_clock),
               "LOG_TIME, master starts before the event clock");
    end

    // The pin of that phase that the truncation of the trip follows
    pin_clock = -1;
    expected_pin = resp_irq_rise - RespOcpIrqClock;
    if (phase >= 0 && code == FaultOcp)
      for (int i = 0; i < resp_ocp_rises[phase].size(); i++)
      if (resp_ocp_rises[phase][i] <= expected_pin) pin_clock = resp_ocp_rises[phase][i];
    check(pin_clock >= 0, "no comparator rise of the faulting phase before the event");
    if (pin_clock >= 0) begin
      $display("  comparator of phase %0d rose in clock %0d, %0d clocks before irq_o", phase,
               pin_clock, resp_irq_rise - pin_clock);
      reference_clock = pin_clock;
      if (pin_clock != expected_pin) begin
        $display(
            "  the pin rose before the truncating clock, inside the blanking, so the budget counts from clock %0d",
            expected_pin);
        reference_clock = expected_pin;
      end
      gates_high = resp_gates_high(6'h3F, reference_clock + RespOcpGateClock - 1);
      safe_report("closed-loop overcurrent from the pin", reference_clock * FineSteps, safe_fine,
                  gates_high, 0, 1'b1);
      check(gates_high > 0, "no gate on when the kill was due");
      if (safe_fine >= 0)
        check_eq(safe_fine / FineSteps - 1 - reference_clock, RespOcpGateClock - 1,
                 "last clock with a gate on, counted from the pin");
    end
    check_eq(fault, 1, "fault_o after the overcurrent");
    status_read(status);
    check(status.state == SeqHiccupWait, $sformatf(
          "state %s, expected SeqHiccupWait", status.state.name()));
  end
  tb_plant_load(LoadNominal, XientStepSlew);
  resp_monitors_clear();
  progress_on = 1'b0;
  case_end();
endtask

// Clocks that the strobe blanks after a fast comparator pin, by the rule of the fault document
// (Fast overvoltage) with the strobe synchronized like the pin: in clock t the unit sees the
// strobe of clock t - 2, and it blanks while it sees the strobe, up to STROBE_LIMIT clocks
function automatic int resp_blanked(longint pin_clock, int strobe_limit);
  int     blanked;
  bit     strobe_seen;
  longint t;
  blanked = 0;
  t = pin_clock + 2;
  forever begin
    strobe_seen = 1'b0;
    foreach (resp_strobe_high[i]) if (resp_strobe_high[i] == t - 2) strobe_seen = 1'b1;
    if (!strobe_seen || blanked >= strobe_limit) break;
    blanked++;
    t++;
  end
  return blanked;
endfunction

// Real fast overvoltage: a source pulls the output up in closed loop with the sampled rule out
// of reach, timed from the comparator pin. With strobes, inverter edges every 3 clocks hold the
// strobe high (the plant keeps at most 512 edges, about 1,500 clocks of them), so the blanking
// runs to STROBE_LIMIT and extends the budget by as many clocks.
task automatic plant_ovp_case(string name, bit strobes);
  bit             reached;
  longint         limit;
  longint         event_clock;
  longint         pin_clock;
  longint         safe_fine;
  int             gates_high;
  int             blanked;
  int             falls;
  logic    [31:0] flt_ov;
  logic    [31:0] flt_ovp;
  status_t        status;
  resp_case_begin(name);
  loop_start(LoadNominal, 20, 1'b0);
  flt_ov = config_words[config_index("FLT_OV")].reset;
  flt_ov[11:0] = 12'hFFF;
  write_config(config_index("FLT_OV"), flt_ov);

  // A strobe every 6 clocks taints every Vout sample, so its warning is left out of the event
  reset_responses();
  if (strobes) response_table[FaultTaintRun] = RespIgnore;
  write_responses();
  commit_and_wait("sampled overvoltage out of reach");
  flt_ovp = config_words[config_index("FLT_OVP")].reset;
  wait_state(SeqRegulate, 1000 * ClocksPerUs, reached);
  check(reached, "no regulation within 1 ms of the enable");
  clocks(200 * ClocksPerUs);
  tb_plant_spikes(0.0, 0.0, 0.0, 0.0);
  u_inverter.spike_permille = 0;
  fault_baseline();
  apb.write(AddrIrqEnable, RespIrqWarnTrip);
  clocks(4);
  resp_watch_begin();
  path_check_on = 1'b0;
  if (strobes) begin
    for (int n = 0; n < 500; n++) tb_plant_edge(real'(3 * n));
    clocks(30);
  end
  $display("  overvoltage source %.1f V through %.1f mOhm in clock %0d%s", OvSourceVolts,
           OvSourceOhms * 1000.0, cycle, strobes ? ", strobe held high by inverter edges" : "");
  tb_plant_overvoltage(OvSourceVolts, OvSourceOhms);
  limit = cycle + 4 * ClocksPerUs;
  while (resp_irq_rise < 0 && cycle < limit) clocks(1);
  check(resp_irq_rise >= 0, "no event within 4 us of the overvoltage onset");
  if (resp_irq_rise >= 0) begin
    event_clock = resp_irq_rise - 2;
    clocks(64);
    safe_fine = resp_safe_fine(6'h3F, event_clock - 64, cycle - 1);

    // The last rise of the pin before the event starts the fault
    pin_clock = -1;
    foreach (resp_ovp_rises[i])
    if (resp_ovp_rises[i] <= resp_irq_rise - RespIrqClock) pin_clock = resp_ovp_rises[i];
    check(pin_clock >= 0, "no comparator rise before the event");
    if (pin_clock >= 0) begin
      falls = 0;
      foreach (resp_ovp_falls[i])
      if (resp_ovp_falls[i] > pin_clock && resp_ovp_falls[i] < resp_irq_rise) falls++;
      check_eq(falls, 0, "falls of the comparator pin between its rise and irq_o");
      blanked = resp_blanked(pin_clock, int'(flt_ovp[27:24]));
      $display(
          "  comparator rose in clock %0d, %0d clocks before irq_o, %0d clocks blanked by the strobe",
          pin_clock, resp_irq_rise - pin_clock, blanked);
      if (strobes) check(blanked > 0, "no clock blanked, so the strobe extension was not tested");
      gates_high = resp_gates_high(6'h3F, pin_clock + RespGateClock - 1 + blanked);
      safe_report($sformatf("%s from the pin", name), pin_clock * FineSteps, safe_fine, gates_high,
                  blanked, 1'b1);
      check(gates_high > 0, "no gate on when the kill was due");
      check_eq(resp_irq_rise - pin_clock, RespIrqClock + blanked, "clocks from the pin to irq_o");
      if (safe_fine >= 0)
        check_eq(safe_fine / FineSteps - 1 - pin_clock, RespGateClock - 1 + blanked,
                 "last clock with a gate on, counted from the pin");
    end
    resp_log_check(FaultOvpFast, 0, RespLatch, event_clock);
    check_eq(fault, 1, "fault_o after the overvoltage");
    status_read(status);
    check(status.state == SeqLatched, $sformatf("state %s, expected SeqLatched", status.state.name()
          ));
    resp_hold_mask = 6'h3F;
    resp_hold_on   = 1'b1;
    clocks(10 * ClocksPerUs);
    check_eq(resp_hold_errors, 0, "gate clocks on in the 10 us after the latch");
  end
  tb_plant_overvoltage(0.0, 0.0);
  resp_monitors_clear();
  progress_on = 1'b0;
  case_end();
endtask

task automatic audit_plant_ovp();
  plant_ovp_case("audit_plant_ovp", 1'b0);
endtask

task automatic audit_plant_ovp_strobe();
  plant_ovp_case("audit_plant_ovp_strobe", 1'b1);
endtask

`TB_CASE_PROCESS(audit_plant_ocp)
`TB_CASE_PROCESS(audit_plant_ovp)
`TB_CASE_PROCESS(audit_plant_ovp_strobe)

// Run the closed-loop trips, then the rows, one case each so that the shards share them
task automatic test_audit_response();
  string only;
  bit    selected;
  selected = $value$plusargs("ROW=%s", only);
  run_case("audit_plant_ocp");
  run_case("audit_plant_ovp");
  run_case("audit_plant_ovp_strobe");
  resp_rows_build();
  foreach (resp_rows[i]) begin
    if (selected && resp_row_name(resp_rows[i]) != only) continue;
    resp_row = resp_rows[i];
    run_case("resp_row_case");
  end
endtask
