// Sequencer expectation FSM

module tb_top_seq_expect
  import qd_pkg::*;
  import tb_top_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [11:0] track_code_i,
    input logic        track_valid_i
);
  // Settings and figures
  bit         enabled = 1'b0;
  longint     transition_slack = 2;
  longint     handover_limit = 4000;
  longint     errors = 0;
  longint     vref_checks = 0;
  longint     pgood_checks = 0;
  longint     transitions = 0;
  longint     softstart_periods = 0;
  longint     softstop_periods = 0;
  longint     regulate_at = -1;
  longint     pgood_rise_at = -1;
  longint     pgood_expect_at = -1;
  longint     off_at = -1;
  longint     softstart_at = -1;
  longint     softstop_at = -1;
  longint     start_level = -1;
  longint     prebias_level = -1;
  longint     prebias_sum = -1;

  // Expected sequencer registers
  seq_state_e state_q = SeqOff;
  longint     level = 0;
  bit         armed_seen = 1'b0;
  int         clean_codes           [$];
  int         last_code = -1;
  longint     last_code_vref = 0;
  bit         in_window = 1'b0;
  bit         near_ref = 1'b0;
  longint     count = 0;
  bit         pgood_expect = 1'b0;
  longint     pgood_mismatch = 0;
  longint     done_at = -1;
  longint     empty_at = -1;
  longint     compared_q = 0;
  longint     vref_prev = 0;
  bit         track_start_on = 1'b0;
  longint     track_start = 0;
  longint     vref_gap = 0;
  longint     vref_track_key = -1;
  longint     target_prev = -1;
  longint     target_older = -1;
  longint     target_oldest = -1;

  // Record one deviation
  function automatic void fail(string text);
    errors++;
    error($sformatf("sequencer expectation, clock %0d: %s", cycle - 1, text));
  endfunction

  function automatic bit run_state(seq_state_e state);
    return state inside {SeqSoftStart, SeqRegulate, SeqSoftStop};
  endfunction

  // Legal transitions of the sequencer document
  function automatic bit legal(seq_state_e from, seq_state_e to);
    if (to == SeqLatched) return 1'b1;
    case (from)
      SeqOff: return to == SeqPrebias;
      SeqPrebias: return to inside {SeqHiccupWait, SeqOff, SeqSoftStart};
      SeqSoftStart: return to inside {SeqHiccupWait, SeqSoftStop, SeqRegulate};
      SeqRegulate: return to inside {SeqHiccupWait, SeqSoftStop};
      SeqSoftStop: return to inside {SeqHiccupWait, SeqSoftStart, SeqOff};
      SeqHiccupWait: return to inside {SeqPrebias, SeqOff};
      SeqLatched: return to inside {SeqHiccupWait, SeqPrebias, SeqOff};
      default: return 1'b0;
    endcase
  endfunction

  function automatic longint toward(longint x, longint g, longint s);
    if (x < g) return x + s < g ? x + s : g;
    if (x > g) return x - s > g ? x - s : g;
    return x;
  endfunction

  // Goal from the active target and margin
  function automatic longint goal_now();
    longint goal;
    goal = longint'(regs_cfg.comp.vref) + 256 * longint'(regs_cfg.seq.margin);
    if (goal < 0) goal = 0;
    if (goal > (1 << 20) - 1) goal = (1 << 20) - 1;
    return goal;
  endfunction

  // Clear between cases
  function automatic void restart();
    state_q = SeqOff;
    level = 0;
    vref_gap = 0;
    vref_track_key = -1;
    target_prev = -1;
    target_older = -1;
    target_oldest = -1;
    armed_seen = 1'b0;
    clean_codes.delete();
    last_code = -1;
    near_ref = 1'b0;
    count = 0;
    pgood_expect = 1'b0;
    pgood_mismatch = 0;
    done_at = -1;
    empty_at = -1;
    compared_q = sample_compared;
    errors = 0;
    vref_checks = 0;
    pgood_checks = 0;
    transitions = 0;
    regulate_at = -1;
    pgood_rise_at = -1;
    pgood_expect_at = -1;
    off_at = -1;
    softstart_at = -1;
    softstop_at = -1;
    start_level = -1;
    prebias_level = -1;
    prebias_sum = -1;
  endfunction

  // Slew of the reference per clean sample, just over a twelfth of a ramp step
  function automatic longint slew(longint step);
    return (step >> 4) + (step >> 6) + (step >> 7) + 1;
  endfunction

  // Follow the published values of the clock that has just ended
  always @(negedge clk_i) begin
    longint     c;
    seq_state_e state;
    bit         master;
    bit         fault_present;
    longint     vref;
    longint     goal;
    longint     window;
    longint     target;
    longint     track_key;
    longint     level_before;
    longint     gap;
    bit         tracking;
    #3;
    c = cycle - 1;
    if (!rst_ni || !enabled) begin
      state_q = SeqOff;
      compared_q = sample_compared;
      vref_prev = 0;
    end else begin
      state = regs_seq_state;
      master = regs_master_start_at == c;
      vref = longint'(comp_vref);
      goal = goal_now();
      window = 256 * longint'(regs_cfg.seq.pgood_window);
      fault_present = regs_fault_in === 1'b1 || regs_allowed !== 6'h3F;

      // Transitions
      if (state != state_q) begin
        transitions++;
        if (!legal(state_q, state)) fail($sformatf("%s to %s", state_q.name(), state.name()));
        if (state == SeqPrebias) prebias_sum = -1;
        if (state == SeqSoftStart && state_q == SeqPrebias) begin
          longint start_ref;
          prebias_level = prebias_sum >= 0 ? (16 * prebias_sum < goal ? 16 * prebias_sum : goal) : -1;

          // Limit the ramp start by the tracking code, as the prebias load does
          start_ref = prebias_level;
          if (prebias_level >= 0 && track_start_on && track_start < prebias_level)
            start_ref = track_start;
          start_level = vref;
          level = start_ref != prebias_level ? prebias_level : vref;
          $display("  expectation FSM: soft start from reference %0d, prebias measurement %0d",
                   vref, prebias_level);
          softstart_at = c;
          armed_seen   = 1'b0;
          if (prebias_level >= 0 && (vref > start_ref + 512 || vref < start_ref - 512))
            fail($sformatf(
                 "soft start from reference %0d, the 16 codes of the prebias measurement and the tracking code give %0d",
                 vref,
                 start_ref
                 ));
        end
        if (state == SeqRegulate) begin
          regulate_at = c;
          if (done_at < 0 || c - done_at > handover_limit)
            fail($sformatf("regulate entered, soft start done expected in clock %0d", done_at));
          else $display("  handover to regulation %0d clocks after the ramp was done", c - done_at);
        end
        if (state == SeqSoftStop) softstop_at = c;
        if (state == SeqOff && state_q == SeqSoftStop) begin
          off_at = c;
          if (empty_at < 0 || c - empty_at > transition_slack + 1)
            fail($sformatf("soft stop ended, level 0 expected in clock %0d", empty_at));
        end
        if (!run_state(state)) begin
          level = 0;
          armed_seen = 1'b0;
        end
        done_at  = -1;
        empty_at = -1;
      end

      // Take the window of the measurement in the first prebias clock with 16 codes, before
      // this clock's sample enters it. The output can move by several codes while the preload
      // words are awaited, so the window at the end of prebias is not the ramp start.
      if (state == SeqPrebias && prebias_sum < 0 && clean_codes.size() == 16) begin
        prebias_sum = 0;
        foreach (clean_codes[i]) prebias_sum += clean_codes[i];
      end

      // The reference slews toward level, limited by the tracking code, by at most a twelfth of
      // a step per clock and never away from that target, and the gap to the target never grows
      // past two steps while the target holds
      level_before = level;
      tracking = regs_cfg.seq.track_en && track_valid_i;
      track_key = tracking ? longint'(track_code_i) : -1;
      target = tracking && 256 * longint'(track_code_i) < level ? 256 * longint'(track_code_i) :
          level;
      if (run_state(state) && run_state(state_q)) begin
        if (vref > vref_prev + slew(
                longint'(regs_cfg.seq.ss_step)
            ) || vref < vref_prev - slew(
                longint'(state == SeqSoftStop ? regs_cfg.seq.stop_step : regs_cfg.seq.ss_step)
            ))
          fail($sformatf("reference moved from %0d to %0d in one clock", vref_prev, vref));
        if (vref != vref_prev && target == target_prev && target_prev == target_older &&
            target_older == target_oldest && (vref > vref_prev) != (target > vref_prev))
          fail($sformatf("reference moved from %0d to %0d, away from %0d", vref_prev, vref, target
               ));
      end
      if (master && run_state(state)) begin
        if (state == SeqSoftStart && armed_seen || state == SeqRegulate)
          level = toward(level, goal, longint'(regs_cfg.seq.ss_step));
        else if (state == SeqSoftStop)
          level = level > longint'(regs_cfg.seq.stop_step) ? level - longint'(regs_cfg.seq.stop_step) : 0;
        gap = target > vref ? target - vref : vref - target;
        vref_checks++;
        if (track_key == vref_track_key && gap > vref_gap && gap > 2 * longint'(regs_cfg.seq.ss_step) +
            2 * longint'(regs_cfg.seq.stop_step))
          fail($sformatf("reference %0d lags its target %0d by %0d", vref, target, gap));
        vref_gap = gap;
        vref_track_key = track_key;
      end
      target_oldest = target_older;
      target_older  = target_prev;
      target_prev   = target;
      if (run_state(state) && dpwm_armed != '0) armed_seen = 1'b1;

      // Soft start done and soft stop empty, predicted for the next clock
      if (state == SeqSoftStart && done_at < 0 && level == goal && armed_seen && last_code >= 0 &&
          256 * longint'(last_code) <= last_code_vref && near_ref)
        done_at = c;
      if (state == SeqSoftStop && empty_at < 0 && level == 0) empty_at = c;
      if (done_at >= 0 && state == SeqSoftStart && c - done_at == handover_limit + 1)
        fail("soft start done, handover to regulation not finished");
      if (empty_at >= 0 && state == SeqSoftStop && c - empty_at > transition_slack + 3)
        fail("level at 0, still in soft stop");

      // Power good against the prediction of the clock before, then the count and the
      // prediction for the next clock
      pgood_checks++;
      if (pgood_expect && pgood_expect_at < 0) pgood_expect_at = c;
      if (regs_pgood_in === 1'b1 && pgood_rise_at < 0) pgood_rise_at = c;
      if ((regs_pgood_in === 1'b1) != pgood_expect) begin
        pgood_mismatch++;
        if (pgood_mismatch == transition_slack + 1)
          fail($sformatf("power good %b, expected %b", regs_pgood_in, pgood_expect));
      end else pgood_mismatch = 0;
      pgood_expect = state == SeqRegulate && !fault_present && in_window &&
          count >= longint'(regs_cfg.seq.pgood_delay);
      if (state != SeqRegulate || fault_present || !in_window) count = 0;
      else if (master && count < longint'(regs_cfg.seq.pgood_delay)) count++;

      // Newest clean sample and its window flag, with the reference of the clock before its
      // valid, seen from the next clock
      if (sample_compared != compared_q) begin
        compared_q = sample_compared;
        clean_codes.push_back(sample_last_code);
        if (clean_codes.size() > 16) void'(clean_codes.pop_front());
        last_code = sample_last_code;
        last_code_vref = vref;
        in_window = 256 * longint'(last_code) >= vref_prev - window &&
            256 * longint'(last_code) <= vref_prev + window;
        near_ref = 256 * longint'(last_code) >= vref_prev - vref_prev / 128;
      end

      if (state == SeqSoftStart && master && level_before != goal) softstart_periods++;
      if (state == SeqSoftStop && master) softstop_periods++;

      // Tracking as the prebias load samples it
      if (state == SeqPrebias) begin
        track_start_on = regs_cfg.seq.track_en && track_valid_i;
        track_start = 256 * longint'(track_code_i);
      end

      state_q   = state;
      vref_prev = vref;
    end
  end

  // Print the soft-start view of the newest clean sample once per master period with +SEQ_TRACE
  bit trace_on = 1'b0;
  initial trace_on = $test$plusargs("SEQ_TRACE");

  always @(negedge clk_i) begin
    longint code_ref;
    #4;
    if (trace_on && rst_ni && regs_master_start_at == cycle - 1 &&
        regs_seq_state inside {SeqSoftStart, SeqRegulate}) begin
      code_ref = 256 * longint'(sample_last_code);
      $display(
          "  seq trace %9.2f us: %s, reference %0d, newest code %0d (%0d), at or below %b, within 1/128 %b",
          real'(cycle) / 480.0, regs_seq_state.name(), comp_vref, sample_last_code,
          code_ref - longint'(comp_vref), code_ref <= longint'(comp_vref),
          code_ref >= longint'(comp_vref) - longint'(comp_vref) / 128);
    end
  end

endmodule
