// Sequencer

`include "qd_assert.svh"

module qd_seq
  import qd_pkg::*;
#(
    parameter int unsigned FillSamples  = 16,
    parameter int unsigned PreloadWords = 2,
    parameter int unsigned PgoodCountW  = 16
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  cfg_seq_t                      cfg_i,
    input  ref_t                          target_i,
    input  logic                          enable_i,
    input  fault_ctrl_t                   fault_i,
    input  vout_sample_t                  vout_i,
    input  aux_sample_t                   aux_i,
    input  vout_code_t                    track_code_i,
    input  logic                          track_valid_i,
    input  timebase_t                     timebase_i,
    input  phase_timing_t [NumPhases-1:0] timing_i,
    input  phase_mask_t                   hs_i,
    input  phase_mask_t                   armed_i,
    input  duty_word_t                    duty_i,
    input  logic                          transient_i,
    output seq_ctrl_t                     ctrl_o,
    output phase_mask_t                   diode_emulation_o,
    output preload_t                      preload_o
);

  // Measurement steps, one clock each up to the preload
  typedef enum logic [2:0] {
    StepCapture  = 3'd0,
    StepMultiply = 3'd1,
    StepRef      = 3'd2,
    StepScale    = 3'd3,
    StepError    = 3'd4,
    StepPreload  = 3'd5,
    StepWords    = 3'd6,
    StepRelease  = 3'd7
  } prebias_step_e;

  localparam int unsigned RecipW = 16;
  localparam int unsigned ProductW = SeqSumW + RecipW;
  localparam int unsigned StartShift = RefW - SeqSumW;
  localparam int unsigned ScaledRefW = RefW + 4;
  localparam int unsigned ErrorDiffW = ScaledRefW + 1;
  localparam int unsigned ErrorShift = 3;
  localparam int unsigned WordsW = $clog2(PreloadWords + 1);

  // The preload is u, the prebias as a duty at the nominal input
  localparam logic [RecipW-1:0] NominalRecip = RecipW'(VinNominalRecip);

  seq_state_e                                state_q;
  seq_state_e                                state_d;
  prebias_step_e                             step_q;
  logic          [               WordsW-1:0] words_q;
  logic                                      ramp_go_q;
  logic                                      rearm_q;
  logic                                      run_q;
  logic                                      soft_start_q;
  logic                                      regulate_q;
  logic                                      follow_q;
  logic                                      handover_q;
  logic                                      stopping_q;
  logic                                      stopping_d;
  logic                                      clamp_q;
  logic                                      clamp_zero_q;
  logic                                      restore_q;
  seq_sum_t                                  start_sum_q;
  logic          [             ProductW-1:0] product_q;
  logic          [           ScaledRefW-1:0] scaled_ref_q;
  error_t                                    error_q;
  logic                                      preload_valid_q;
  duty_t                                     duty_last_q;
  logic                                      preload_skip_q;

  seq_sum_t                                  sum16;
  seq_sum_t                                  sum12;
  logic                                      filled;
  aux_code_t                                 vin;
  logic                                      vin_valid;
  ref_t                                      vref;
  logic                                      at_goal;
  logic                                      at_zero;
  logic                                      below;
  logic                                      near;
  logic                                      over;
  logic                                      pgood;

  logic                                      run_now;
  logic                                      run_next;
  logic                                      hiccup_request;
  logic                                      wait_over;
  logic                                      fault_any;
  logic                                      captured;
  logic                                      words_done;
  logic                                      ramp_done;
  logic                                      clamp_start;
  logic                                      clamp_over;
  logic                                      measure;
  logic                                      release_start;
  logic                                      release_clear;
  logic                                      release_done;
  phase_mask_t                               released;
  logic                                      clear;
  logic                                      slew_run;
  logic                                      slew_stop;
  logic signed   [           ErrorDiffW-1:0] error_diff;
  logic signed   [ErrorDiffW-ErrorShift-1:0] error_scaled;
  error_t                                    error_sat;
  logic                                      unused_inputs;

  // Check parameters
  if (PreloadWords < 2) begin : gen_words_error
    $error("qd_seq needs PreloadWords of at least 2");
  end

  // Window, Vin, ramp and power good
  qd_seq_window #(
      .FillSamples(FillSamples)
  ) u_window (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .vout_i     (vout_i),
      .aux_i      (aux_i),
      .sum16_o    (sum16),
      .sum12_o    (sum12),
      .filled_o   (filled),
      .vin_o      (vin),
      .vin_valid_o(vin_valid)
  );

  qd_seq_ramp u_ramp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ss_step_i     (cfg_i.ss_step),
      .stop_step_i   (cfg_i.stop_step),
      .margin_i      (cfg_i.margin),
      .track_en_i    (cfg_i.track_en),
      .target_i      (target_i),
      .master_start_i(timebase_i.master_start),
      .track_code_i  (track_code_i),
      .track_valid_i (track_valid_i),
      .clear_i       (clear),
      .start_load_i  (state_q == SeqPrebias && step_q == StepMultiply),
      .start_i       ({start_sum_q, {StartShift{1'b0}}}),
      .ref_load_i    (state_q == SeqPrebias && step_q == StepRef),
      .slew_run_i    (slew_run),
      .slew_stop_i   (slew_stop),
      .ref_update_i  (run_now),
      .sample_i      (vout_i.valid),
      .vref_o        (vref),
      .at_goal_o     (at_goal),
      .at_zero_o     (at_zero)
  );

  qd_seq_pgood #(
      .PgoodCountW(PgoodCountW)
  ) u_pgood (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .window_i       (cfg_i.pgood_window),
      .delay_i        (cfg_i.pgood_delay),
      .sample_valid_i (vout_i.valid),
      .code_i         (vout_i.code),
      .vref_i         (vref),
      .master_start_i (timebase_i.master_start),
      .regulate_i     (state_q == SeqRegulate),
      .regulate_next_i(state_d == SeqRegulate),
      .soft_start_i   (state_q == SeqSoftStart),
      .fault_i        (fault_any),
      .below_o        (below),
      .near_o         (near),
      .over_o         (over),
      .pgood_o        (pgood)
  );

  // Release diode emulation channel by channel after the handover preload
  qd_seq_release u_release (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (release_clear),
      .start_i   (release_start),
      .timing_i  (timing_i),
      .hs_i      (hs_i),
      .armed_i   (armed_i),
      .released_o(released),
      .done_o    (release_done)
  );

  // Conditions of the transitions
  assign hiccup_request = fault_i.hiccup && !fault_i.restart;
  assign wait_over = fault_i.restart || !fault_i.hiccup;
  assign fault_any = fault_i.fault || fault_i.hiccup || fault_i.latched || (fault_i.kill != '0);
  // Wait for a Vin code too, so the feed-forward of qd_comp holds a measured input at the start
  assign captured = filled && vin_valid;
  assign words_done = step_q == StepWords && duty_i.valid && words_q == WordsW'(PreloadWords - 1);
  assign ramp_done = at_goal && ramp_go_q && below && near && !clamp_q;
  assign clamp_over = over || (restore_q && below);
  assign clamp_start = state_q == SeqSoftStart && !handover_q && !clamp_q && clamp_over &&
      !ramp_done;
  assign measure = (state_q == SeqPrebias && state_d == SeqPrebias) ||
      (state_q == SeqSoftStart && state_d == SeqSoftStart && (handover_q || clamp_q)) ||
      (state_q == SeqSoftStop && state_d == SeqSoftStop && stopping_q);
  assign release_start = state_q == SeqSoftStart && handover_q && words_done;
  assign release_clear = state_d != SeqSoftStart;

  // Hold diode emulation into soft stop until the handover preload has reached u, unless the
  // handover has already sent it
  assign stopping_d = state_d == SeqSoftStop &&
      ((state_q == SeqSoftStart && step_q != StepRelease) || (stopping_q && !words_done));

  always_comb begin
    state_d = state_q;
    if (fault_i.latched) begin
      state_d = SeqLatched;
    end else begin
      unique case (state_q)
        SeqOff: begin
          if (enable_i && !fault_i.hiccup) state_d = SeqPrebias;
        end
        SeqPrebias: begin
          if (hiccup_request) state_d = SeqHiccupWait;
          else if (!enable_i) state_d = SeqOff;
          else if (words_done) state_d = SeqSoftStart;
        end
        SeqSoftStart: begin
          if (hiccup_request) state_d = SeqHiccupWait;
          else if (!enable_i) state_d = SeqSoftStop;
          else if (step_q == StepRelease && release_done) state_d = SeqRegulate;
        end
        SeqRegulate: begin
          if (hiccup_request) state_d = SeqHiccupWait;
          else if (!enable_i) state_d = SeqSoftStop;
        end
        SeqSoftStop: begin
          if (hiccup_request) state_d = SeqHiccupWait;
          else if (enable_i) state_d = SeqSoftStart;
          else if (at_zero) state_d = SeqOff;
        end
        SeqHiccupWait: begin
          if (wait_over) state_d = enable_i ? SeqPrebias : SeqOff;
        end
        SeqLatched: begin
          if (hiccup_request) state_d = SeqHiccupWait;
          else state_d = enable_i ? SeqPrebias : SeqOff;
        end
        default: state_d = SeqOff;
      endcase
    end
  end

  assign run_now = state_q == SeqSoftStart || state_q == SeqRegulate || state_q == SeqSoftStop;
  assign run_next = state_d == SeqSoftStart || state_d == SeqRegulate || state_d == SeqSoftStop;
  assign clear = state_d == SeqOff || state_d == SeqHiccupWait || state_d == SeqLatched;
  assign slew_run = (state_q == SeqSoftStart && ramp_go_q) ||
      (state_q == SeqRegulate && !transient_i);
  assign slew_stop = state_q == SeqSoftStop;

  // Preload error, (12 vref - 256 W12) / 8 saturated like the compensator error
  assign error_diff = $signed(
      {1'b0, scaled_ref_q}
  ) - $signed(
      {{(ErrorDiffW - SeqSumW - RefFracW) {1'b0}}, sum12, {RefFracW{1'b0}}}
  );
  assign error_scaled = error_diff[ErrorDiffW-1:ErrorShift];

  always_comb begin
    if (error_scaled > $signed((ErrorDiffW - ErrorShift)'({1'b0, {(ErrorW - 1) {1'b1}}}))) begin
      error_sat = {1'b0, {(ErrorW - 1) {1'b1}}};
    end else if (error_scaled < -$signed(
            (ErrorDiffW - ErrorShift)'({1'b0, {(ErrorW - 1) {1'b1}}})
        ) - 1) begin
      error_sat = {1'b1, {(ErrorW - 1) {1'b0}}};
    end else begin
      error_sat = error_scaled[ErrorW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= SeqOff;
      step_q          <= StepCapture;
      words_q         <= '0;
      ramp_go_q       <= 1'b0;
      rearm_q         <= 1'b0;
      run_q           <= 1'b0;
      soft_start_q    <= 1'b0;
      regulate_q      <= 1'b0;
      follow_q        <= 1'b0;
      handover_q      <= 1'b0;
      stopping_q      <= 1'b0;
      clamp_q         <= 1'b0;
      clamp_zero_q    <= 1'b0;
      restore_q       <= 1'b0;
      start_sum_q     <= '0;
      product_q       <= '0;
      scaled_ref_q    <= '0;
      error_q         <= '0;
      preload_valid_q <= 1'b0;
      duty_last_q     <= '0;
      preload_skip_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      rearm_q <= state_q == SeqPrebias && state_d == SeqSoftStart;

      // Keep the decodes that reach the gates in registers of their own
      run_q <= run_next;
      soft_start_q <= state_d == SeqSoftStart;
      regulate_q <= state_d == SeqRegulate;

      // Feed reference moves forward into u only where the stage conducts continuously
      follow_q <= state_d == SeqRegulate || (state_d == SeqSoftStop && !stopping_d);
      stopping_q <= stopping_d;

      // Let the soft-start ramp move once a channel is armed
      if (!run_next) begin
        ramp_go_q <= 1'b0;
      end else if (run_now && armed_i != '0) begin
        ramp_go_q <= 1'b1;
      end

      // Hand soft start over to regulation once the ramp is done
      if (state_d != SeqSoftStart) begin
        handover_q <= 1'b0;
      end else if (state_q == SeqSoftStart && ramp_done) begin
        handover_q <= 1'b1;
      end

      // Clamp an overshoot in diode emulation, or restore the duty at the reference
      if (state_d != SeqSoftStart || (clamp_q && words_done)) begin
        clamp_q <= 1'b0;
      end else if (clamp_start) begin
        clamp_q <= 1'b1;
      end
      if (clamp_start) clamp_zero_q <= over;

      // Owe the output its measured duty after a zero clamp. The compensator alone climbs from 0
      // too slowly in discontinuous conduction, and the output would sag far below the ramp.
      if (state_d != SeqSoftStart || handover_q) begin
        restore_q <= 1'b0;
      end else if (clamp_start) begin
        restore_q <= over;
      end

      // Step through the measurement and preload
      if (!measure) begin
        step_q  <= StepCapture;
        words_q <= '0;
      end else begin
        unique case (step_q)
          StepCapture: begin
            if (captured) begin
              start_sum_q <= sum16;
              step_q      <= StepMultiply;
            end
          end
          StepMultiply: begin
            product_q <= start_sum_q * NominalRecip;
            step_q    <= StepRef;
          end
          StepRef: begin
            // Send no duty over an overshoot in soft start. In diode emulation at light load any
            // pulse lifts the output further, and the load alone must bring it down.
            if (clamp_q && clamp_zero_q) product_q <= '0;

            // Leave a compensator that already holds the continuous duty alone in the handover
            preload_skip_q <= ((state_q == SeqSoftStart && handover_q) || stopping_q) &&
                duty_last_q >= product_q[ProductW-1:ProductW-DutyW];
            step_q <= StepScale;
          end
          StepScale: begin
            scaled_ref_q <= {1'b0, vref, 3'b000} + {2'b00, vref, 2'b00};

            // Send no duty either over a prebias above the reference, which the goal or the
            // tracking code has limited
            if (state_q == SeqPrebias && {start_sum_q, {StartShift{1'b0}}} > vref) begin
              product_q <= '0;
            end
            step_q <= StepError;
          end
          StepError: begin
            error_q <= error_sat;
            step_q  <= StepPreload;
          end
          StepPreload: step_q <= StepWords;
          StepWords: begin
            if (duty_i.valid) words_q <= words_q + 1'b1;
            if (release_start) step_q <= StepRelease;
          end
          StepRelease: step_q <= StepRelease;
          default:     step_q <= StepCapture;
        endcase
      end

      preload_valid_q <= measure && step_q == StepError && !preload_skip_q;

      // Keep the newest common duty
      if (duty_i.valid) duty_last_q <= duty_i.duty;
    end
  end

  assign unused_inputs = ^{fault_i.allowed, timebase_i.now, timebase_i.period,
                           timebase_i.master_index, duty_i.tag,
                           product_q[ProductW-DutyW-1:0], vin,
                           error_diff[ErrorShift-1:0]};

  // Outputs
  assign ctrl_o.state = state_q;
  assign ctrl_o.run = run_q;
  assign ctrl_o.vref = vref;
  assign ctrl_o.rearm = rearm_q;
  assign ctrl_o.soft_start = soft_start_q;
  assign ctrl_o.regulate = regulate_q;
  assign ctrl_o.pgood = pgood;
  assign ctrl_o.follow = follow_q;
  assign diode_emulation_o = soft_start_q ? ~released : {NumPhases{stopping_q}};

  assign preload_o.valid = preload_valid_q;
  assign preload_o.duty = product_q[ProductW-1:ProductW-DutyW];
  assign preload_o.error = error_q;

  `QD_ASSERT(
      SeqStateLegal_A,
      state_q inside {SeqOff, SeqPrebias, SeqSoftStart, SeqRegulate, SeqSoftStop, SeqHiccupWait, SeqLatched})
  `QD_ASSERT(SeqRunStates_A,
             ctrl_o.run == (state_q inside {SeqSoftStart, SeqRegulate, SeqSoftStop}))
  `QD_ASSERT(
      SeqDecode_A,
      ctrl_o.soft_start == (state_q == SeqSoftStart) && ctrl_o.regulate == (state_q == SeqRegulate))
  `QD_ASSERT(SeqFollowStates_A,
             ctrl_o.follow == (state_q == SeqRegulate || (state_q == SeqSoftStop && !stopping_q)))
  `QD_ASSERT_IMPL(SeqPgoodRegulate_A, ctrl_o.pgood, state_q == SeqRegulate)
  `QD_ASSERT_IMPL(SeqRearmOnce_A, ctrl_o.rearm, state_q == SeqSoftStart && $past(state_q)
                  == SeqPrebias)
  `QD_ASSERT_IMPL(
      SeqPreloadPrebias_A, preload_o.valid,
      state_q == SeqPrebias || (state_q == SeqSoftStart && (handover_q || clamp_q)) || (state_q == SeqSoftStop && stopping_q))
  `QD_ASSERT_IMPL(SeqClampAlone_A, clamp_q, !handover_q && state_q == SeqSoftStart)
  `QD_ASSERT_NEXT(SeqLatchedFollows_A, fault_i.latched, state_q == SeqLatched)
  `QD_ASSERT_NEXT(SeqHiccupFollows_A, fault_i.hiccup && !fault_i.restart && state_q != SeqOff,
                  state_q inside {SeqHiccupWait, SeqLatched})
  `QD_ASSERT_NEXT(
      SeqRestartRetrip_A, $past(fault_i.restart)
      && fault_i.hiccup && !fault_i.restart && !fault_i.latched && state_q == SeqPrebias,
      state_q == SeqHiccupWait)
  `QD_ASSERT_IMPL(SeqEmulationSoftStart_A, diode_emulation_o != '0,
                  state_q == SeqSoftStart || (state_q == SeqSoftStop && stopping_q))
  `QD_ASSERT_IMPL(SeqRegulateReleased_A, state_q == SeqSoftStart && state_d == SeqRegulate,
                  step_q == StepRelease && released == '1)
  `QD_ASSERT(SeqWordsBound_A, words_q <= WordsW'(PreloadWords))
  `QD_ASSERT_KNOWN(SeqKnown_A, {ctrl_o, preload_o})

  `QD_COVER(SeqRestartCover_C, state_q == SeqPrebias && state_d == SeqSoftStart)
  `QD_COVER(SeqClampCover_C, clamp_start)
  `QD_COVER(SeqRestoreCover_C, clamp_start && !over)
  `QD_COVER(SeqRegulateCover_C, state_q == SeqSoftStart && state_d == SeqRegulate)
  `QD_COVER(SeqStopCover_C, state_q == SeqSoftStop && state_d == SeqOff)
  `QD_COVER(SeqStopReturnCover_C, state_q == SeqSoftStop && state_d == SeqSoftStart)
  `QD_COVER(SeqHiccupRestartCover_C, state_q == SeqHiccupWait && state_d == SeqPrebias)
  `QD_COVER(SeqLatchReleaseCover_C, state_q == SeqLatched && state_d == SeqPrebias)
  `QD_COVER(SeqPgoodCover_C, ctrl_o.pgood)

endmodule
