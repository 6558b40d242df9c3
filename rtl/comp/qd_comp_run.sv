// Compensator state and run sequencer

`include "qd_assert.svh"

module qd_comp_run
  import qd_pkg::*;
#(
    parameter int unsigned ProductW = CoefW + ErrorW,
    parameter int unsigned HistoryFracW = 16,
    parameter int unsigned HistoryW = ErrorW + HistoryFracW,
    parameter int unsigned FollowW = 32
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  cfg_comp_t                  cfg_i,
    input  preload_t                   preload_i,
    input  logic                       hold_swap_i,
    input  logic                       freeze_i,
    input  logic                       accept_i,
    input  logic                       in_flight_i,
    input  logic                       commit_i,
    input  duty_t                      commit_duty_i,
    input  error_t                     commit_error_i,
    input  logic signed [HistoryW-1:0] commit_history_i,
    input  duty_t                      commit_min_i,
    input  duty_t                      commit_max_i,
    input  comp_hold_e                 commit_hold_i,
    input  logic signed [ FollowW-1:0] follow_step_i,
    input  logic signed [ProductW-1:0] product_i,
    output coef_t                      b0_o,
    output logic                       issue_o,
    output coef_t                      issue_coef_o,
    output error_t                     issue_data_o,
    output acc_t                       sum_o,
    output logic                       sum_write_o,
    output logic                       bank_o,
    output comp_hold_e                 hold_o,
    output duty_t                      hold_duty_o,
    output logic                       preloaded_o,
    output logic                       busy_o
);

  // The six full products lie within +-2^40 and the three fraction terms within +-2^23, so the
  // exact sum fits in 44 bits.
  localparam int unsigned SumW = 44;
  localparam int unsigned RoundW = SumW - CoefFracW;
  localparam logic [SumW-1:0] RoundHalf = SumW'(1) << (CoefFracW - 1);

  localparam int unsigned HistoryDepth = 3;

  typedef logic signed [HistoryW-1:0] history_t;
  typedef logic signed [HistoryW:0] history_wide_t;
  typedef logic signed [ErrorW-1:0] whole_t;

  localparam int unsigned ErrorWideW = ErrorW + 1;
  typedef logic signed [ErrorWideW-1:0] error_wide_t;

  // State
  error_t                     error_history_q     [HistoryDepth];
  history_t                   output_history_q    [HistoryDepth];
  error_t                     history_whole       [HistoryDepth];
  error_t                     history_fraction    [HistoryDepth];
  acc_t                       sum_q;
  logic                       bank_q;
  logic                       preloaded_q;
  comp_hold_e                 hold_q;
  duty_t                      hold_duty_q;

  // Pending preload
  logic                       pending_q;
  duty_t                      pending_duty_q;
  error_t                     pending_error_q;

  // Run
  logic                       run_q;
  comp_step_e                 step_q;
  logic                       rewrite_q;
  logic                       by_commit_q;
  logic                       use_preload_q;
  duty_t                      rewrite_duty_q;
  error_t                     rewrite_error_q;
  whole_t                     rewrite_output_q;

  comp_bank_t                 bank_coef;
  logic                       swap_due;
  logic                       want_preload;
  logic                       commit_rewrite;
  logic                       commit_shift;
  logic                       engine_free;
  logic                       preload_start;
  logic                       abandon;
  logic                       run_end;
  duty_t                      preload_duty;
  error_t                     preload_raw;
  error_wide_t                preload_above;
  error_wide_t                preload_below;
  error_t                     preload_error;

  logic                       issue_step;
  logic                       add_step;
  logic                       pole_step;
  logic                       clear_step;
  logic                       fraction_step;
  logic signed   [  SumW-1:0] magnitude;
  logic signed   [  SumW-1:0] term;
  logic signed   [  SumW-1:0] acc_sum;
  logic                       acc_settled;
  logic signed   [RoundW-1:0] round_sum;
  logic signed   [RoundW-1:0] rewrite_output_wide;
  whole_t                     rewrite_output_sat;
  logic                       rewrite_output_fits;
  acc_t                       sum_sat;
  history_t                   history_low;
  history_t                   history_high;
  history_wide_t              moved_q             [HistoryDepth];
  history_t                   history_moved       [HistoryDepth];

  // Select the active bank
  assign bank_coef      = bank_q ? cfg_i.bank1 : cfg_i.bank0;
  assign b0_o           = bank_coef.b0;

  // Decide the commit action
  assign swap_due       = (cfg_i.bank_sel != bank_q) && !hold_swap_i && !freeze_i;
  assign want_preload   = preload_i.valid || pending_q;
  assign commit_rewrite = commit_i && (want_preload || swap_due);
  assign commit_shift   = commit_i && !want_preload && !swap_due && !freeze_i;

  // Start a preload outside a sample, after any commit run
  assign engine_free    = !run_q || !by_commit_q || (step_q == StepLast);
  assign preload_start  = want_preload && !in_flight_i && engine_free;
  assign abandon        = run_q && !by_commit_q && (accept_i || preload_start);
  assign run_end        = run_q && (step_q == StepLast) && !abandon;

  assign preload_duty   = preload_i.valid ? preload_i.duty : pending_duty_q;
  assign preload_raw    = preload_i.valid ? preload_i.error : pending_error_q;

  // Pass the preload error through the dead band of the sample path
  assign preload_above  = ErrorWideW'(preload_raw) - ErrorWideW'(CompDeadBand);
  assign preload_below  = ErrorWideW'(preload_raw) + ErrorWideW'(CompDeadBand);

  always_comb begin
    if (!preload_above[ErrorWideW-1] && (preload_above != '0)) begin
      preload_error = error_t'(preload_above);
    end else if (preload_below[ErrorWideW-1]) begin
      preload_error = error_t'(preload_below);
    end else begin
      preload_error = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q           <= 1'b0;
      step_q          <= StepRewriteB0;
      rewrite_q       <= 1'b0;
      by_commit_q     <= 1'b0;
      use_preload_q   <= 1'b0;
      rewrite_duty_q  <= '0;
      rewrite_error_q <= '0;
    end else if (commit_rewrite || commit_shift) begin
      run_q           <= 1'b1;
      step_q          <= commit_rewrite ? StepRewriteB0 : StepShiftA1;
      rewrite_q       <= commit_rewrite;
      by_commit_q     <= 1'b1;
      use_preload_q   <= want_preload;
      rewrite_duty_q  <= want_preload ? preload_duty : commit_duty_i;
      rewrite_error_q <= want_preload ? preload_error : commit_error_i;
    end else if (preload_start) begin
      run_q           <= 1'b1;
      step_q          <= StepRewriteB0;
      rewrite_q       <= 1'b1;
      by_commit_q     <= 1'b0;
      use_preload_q   <= 1'b1;
      rewrite_duty_q  <= preload_duty;
      rewrite_error_q <= preload_error;
    end else if (abandon || run_end) begin
      run_q <= 1'b0;
    end else if (run_q) begin
      step_q <= comp_step_e'(step_q + 1'b1);
    end
  end

  // Hold the newest preload until a run takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= 1'b0;
      pending_duty_q  <= '0;
      pending_error_q <= '0;
    end else begin
      if (preload_i.valid) begin
        pending_duty_q  <= preload_i.duty;
        pending_error_q <= preload_i.error;
      end
      if (preload_start || (commit_rewrite && want_preload)) begin
        pending_q <= 1'b0;
      end else if (preload_i.valid || abandon) begin
        pending_q <= 1'b1;
      end
    end
  end

  // Split every history value into multiplier operands
  always_comb begin
    for (int i = 0; i < HistoryDepth; i++) begin
      history_whole[i] = output_history_q[i][HistoryW-1:HistoryFracW];
      history_fraction[i] = {
        {(ErrorW - HistoryFracW) {1'b0}}, output_history_q[i][HistoryFracW-1:0]
      };
    end
  end

  // Pick the product for this step: b with e_h in a rewrite, a with the fractions in a shift,
  // then the six history products in both
  assign issue_step = run_q && ((rewrite_q ? (step_q <= StepRewriteB3) :
                                  ((step_q >= StepShiftA1) && (step_q <= StepRound))) ||
                                 ((step_q >= StepSumB1) && (step_q <= StepSumA3)));
  assign issue_o = issue_step && !abandon;

  always_comb begin
    issue_coef_o = bank_coef.b0;
    issue_data_o = rewrite_error_q;
    unique case (step_q)
      StepRewriteB1: issue_coef_o = bank_coef.b1;
      StepRewriteB2: issue_coef_o = bank_coef.b2;
      StepRewriteB3: issue_coef_o = bank_coef.b3;
      StepShiftA1: begin
        issue_coef_o = bank_coef.a1;
        issue_data_o = history_fraction[0];
      end
      StepShiftA2: begin
        issue_coef_o = bank_coef.a2;
        issue_data_o = history_fraction[1];
      end
      // A shift run issues its last fraction product in the rounding step of a rewrite run
      StepRound: begin
        issue_coef_o = bank_coef.a3;
        issue_data_o = history_fraction[2];
      end
      StepSumB1: begin
        issue_coef_o = bank_coef.b1;
        issue_data_o = rewrite_q ? rewrite_error_q : error_history_q[0];
      end
      StepSumB2: begin
        issue_coef_o = bank_coef.b2;
        issue_data_o = rewrite_q ? rewrite_error_q : error_history_q[1];
      end
      StepSumB3: begin
        issue_coef_o = bank_coef.b3;
        issue_data_o = rewrite_q ? rewrite_error_q : error_history_q[2];
      end
      StepSumA1: begin
        issue_coef_o = bank_coef.a1;
        issue_data_o = rewrite_q ? rewrite_output_q : history_whole[0];
      end
      StepSumA2: begin
        issue_coef_o = bank_coef.a2;
        issue_data_o = rewrite_q ? rewrite_output_q : history_whole[1];
      end
      StepSumA3: begin
        issue_coef_o = bank_coef.a3;
        issue_data_o = rewrite_q ? rewrite_output_q : history_whole[2];
      end
      default: ;
    endcase
  end

  // Add each product three steps after its issue, fraction products shifted and a products
  // negated
  assign clear_step = run_q && ((step_q == StepRewriteB0) ||
                                (step_q == (rewrite_q ? StepSumB1 : StepShiftA1)));
  assign add_step = run_q && (rewrite_q ?
      (((step_q >= StepRewriteB3) && (step_q <= StepShiftA1)) ||
       ((step_q >= StepSumA1) && (step_q <= StepAddA3))) :
      ((step_q >= StepSumB1) && (step_q <= StepAddA3)));
  assign fraction_step = !rewrite_q && (step_q >= StepSumB1) && (step_q <= StepSumB3);
  assign pole_step = fraction_step || (step_q >= StepAddA1);
  assign magnitude = fraction_step ? SumW'(product_i >>> HistoryFracW) : SumW'(product_i);
  assign term = pole_step ? ~magnitude : magnitude;

  qd_comp_acc #(
      .Width(SumW)
  ) u_acc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_step),
      .clear_value_i((step_q == StepRewriteB0) ? RoundHalf : '0),
      .add_i        (add_step),
      .term_i       (term),
      .carry_i      (pole_step),
      .sum_o        (acc_sum),
      .settled_o    (acc_settled)
  );

  // Subtract the rounded sum from the rewrite duty
  assign round_sum = acc_sum[SumW-1:CoefFracW];
  assign rewrite_output_wide = $signed({{(RoundW - DutyW) {1'b0}}, rewrite_duty_q}) - round_sum;

  // Saturate to the history width
  assign rewrite_output_sat = whole_t'(sat_signed(sat_value_t'(rewrite_output_wide), ErrorW));
  assign rewrite_output_fits = (rewrite_output_sat == whole_t'(rewrite_output_wide));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rewrite_output_q <= '0;
    end else if (run_q && (step_q == StepRound)) begin
      rewrite_output_q <= rewrite_output_sat;
    end
  end

  // Saturate the history sum to 40 bits
  assign sum_sat = acc_t'(sat_signed(sat_value_t'(acc_sum), AccW));

  // Move the histories by the reference step ahead of the commit. Every value is settled from
  // clock c + 6, and a run writes the histories no later than the clock before the next sample.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < HistoryDepth; i++) begin
        moved_q[i] <= '0;
      end
    end else begin
      moved_q[0] <= history_wide_t'(commit_history_i) + history_wide_t'(follow_step_i);
      for (int i = 1; i < HistoryDepth; i++) begin
        moved_q[i] <= history_wide_t'(output_history_q[i-1]) + history_wide_t'(follow_step_i);
      end
    end
  end

  // Clamp the moved histories to the limits of the new value. When Vin falls, the limit of u
  // drops at once, and older values left above it would pull the next outputs below the new
  // limit while the error still asks for more.
  assign history_low  = history_t'({commit_min_i, {HistoryFracW{1'b0}}});
  assign history_high = history_t'({commit_max_i, {HistoryFracW{1'b0}}});

  always_comb begin
    for (int i = 0; i < HistoryDepth; i++) begin
      if (moved_q[i] > history_wide_t'(history_high)) begin
        history_moved[i] = history_high;
      end else if (moved_q[i] < history_wide_t'(history_low)) begin
        history_moved[i] = history_low;
      end else begin
        history_moved[i] = history_t'(moved_q[i]);
      end
    end
  end

  // Check the whole output history against the limits of the last commit
`ifndef QD_NO_ASSERT
  logic history_inside;

  always_comb begin
    history_inside = 1'b1;
    for (int i = 0; i < HistoryDepth; i++) begin
      if ((output_history_q[i] > history_high) || (output_history_q[i] < history_low)) begin
        history_inside = 1'b0;
      end
    end
  end
`endif

  // Update the state at a commit and at the end of a run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < HistoryDepth; i++) begin
        error_history_q[i]  <= '0;
        output_history_q[i] <= '0;
      end
      sum_q       <= '0;
      bank_q      <= 1'b0;
      preloaded_q <= 1'b0;
    end else begin
      if (commit_i && swap_due) begin
        bank_q <= cfg_i.bank_sel;
      end
      if (commit_shift) begin
        error_history_q[0] <= commit_error_i;
        error_history_q[1] <= error_history_q[0];
        error_history_q[2] <= error_history_q[1];
        for (int i = 0; i < HistoryDepth; i++) begin
          output_history_q[i] <= history_moved[i];
        end
      end
      if (run_end) begin
        sum_q <= sum_sat;
        if (rewrite_q) begin
          for (int i = 0; i < HistoryDepth; i++) begin
            error_history_q[i]  <= rewrite_error_q;
            output_history_q[i] <= {rewrite_output_q, {HistoryFracW{1'b0}}};
          end
        end
      end
      if (run_end && use_preload_q) begin
        preloaded_q <= 1'b1;
      end else if (accept_i) begin
        preloaded_q <= 1'b0;
      end
    end
  end

  // Follow the limit hold at every commit that keeps the filter running. A preload starts the
  // filter afresh, so its rewrite clears the hold.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= CompHoldNone;
      hold_duty_q <= '0;
    end else if (commit_i && !want_preload && !freeze_i) begin
      hold_q      <= commit_hold_i;
      hold_duty_q <= commit_duty_i;
    end else if (run_end && use_preload_q) begin
      hold_q <= CompHoldNone;
    end
  end

  // The reference comes in on its own port
  logic unused_cfg_vref;
  assign unused_cfg_vref = ^{cfg_i.vref, cfg_i.vin_jump};

  assign sum_o           = sum_q;
  assign sum_write_o     = run_end;
  assign bank_o          = bank_q;
  assign hold_o          = hold_q;
  assign hold_duty_o     = hold_duty_q;
  assign preloaded_o     = preloaded_q;
  assign busy_o          = run_q;

  // Run checks
  `QD_ASSERT(CompRunIdleAtCommit_A, !(commit_i && run_q))
  `QD_ASSERT(CompCommitRunSpacing_A, !(accept_i && run_q && by_commit_q))
  `QD_ASSERT_IMPL(CompAccSettled_A,
                  run_q && ((rewrite_q && (step_q == StepRound)) || (step_q == StepLast)),
                  acc_settled)
  `QD_ASSERT_NEXT(CompHistoryAllClamp_A, commit_shift && (commit_min_i <= commit_max_i),
                  history_inside)
  `QD_COVER(CompHistoryOlderClamp_C,
            commit_shift && (history_wide_t'(history_moved[1]) != moved_q[1]))
  `QD_COVER(CompFollowShift_C, commit_shift && (follow_step_i != '0))
  `QD_COVER(CompSwap_C, commit_i && swap_due)
  `QD_COVER(CompSwapHeld_C, commit_i && (cfg_i.bank_sel != bank_q) && hold_swap_i && !freeze_i)
  `QD_COVER(CompPreloadAbandon_C, abandon && accept_i)
  `QD_COVER(CompPreloadRestart_C, abandon && preload_start)
  `QD_COVER(CompPreloadWait_C, preload_i.valid && run_q && by_commit_q && (step_q != StepLast))
  `QD_COVER(CompPreloadAtCommit_C, commit_i && want_preload && swap_due)
  `QD_COVER(CompFreezeCommit_C, commit_i && freeze_i && !want_preload)
  `QD_COVER(CompRewriteSat_C, run_q && rewrite_q && (step_q == StepRound) && !rewrite_output_fits)

endmodule
