// Sequencer reference ramp

`include "qd_assert.svh"

module qd_seq_ramp
  import qd_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic        [15:0] ss_step_i,
    input  logic        [15:0] stop_step_i,
    input  logic signed [11:0] margin_i,
    input  logic               track_en_i,
    input  ref_t               target_i,
    input  logic               master_start_i,
    input  vout_code_t         track_code_i,
    input  logic               track_valid_i,
    input  logic               clear_i,
    input  logic               start_load_i,
    input  ref_t               start_i,
    input  logic               ref_load_i,
    input  logic               slew_run_i,
    input  logic               slew_stop_i,
    input  logic               ref_update_i,
    input  logic               sample_i,
    output ref_t               vref_o,
    output logic               at_goal_o,
    output logic               at_zero_o
);

  localparam int unsigned MarginW = 12;
  localparam int unsigned GoalSumW = RefW + 2;
  localparam int unsigned UpW = RefW + 1;
  localparam int unsigned DownW = RefW + 2;
  localparam ref_t RefMax = '1;
  localparam int unsigned StepW = 16;

  ref_t                       goal_q;
  ref_t                       level_q;
  ref_t                       vref_q;
  logic        [     UpW-1:0] level_up_q;
  logic signed [   DownW-1:0] level_down_q;
  logic signed [   DownW-1:0] level_stop_q;
  logic        [   StepW-1:0] rise_part_q;
  logic        [   StepW-1:0] stop_part_q;
  logic        [   StepW-1:0] rise_slew_q;
  logic        [   StepW-1:0] stop_slew_q;
  logic        [     UpW-1:0] vref_rise_q;
  logic signed [   DownW-1:0] vref_fall_q;
  logic                       vref_moved_q;
  ref_t                       track_q;
  logic                       track_sel_q;

  logic signed [GoalSumW-1:0] goal_sum;
  logic signed [GoalSumW-1:0] margin_scaled;
  ref_t                       goal_d;
  ref_t                       level_d;
  ref_t                       vref_d;
  ref_t                       level_toward;
  ref_t                       level_stopped;
  ref_t                       start_level;
  ref_t                       vref_tracked;
  ref_t                       vref_slewed;
  logic        [   StepW-1:0] fall_slew;

  // Target with margin, clamped to the reference range
  assign margin_scaled = {
    {(GoalSumW - MarginW - RefFracW) {margin_i[MarginW-1]}}, margin_i, {RefFracW{1'b0}}
  };
  assign goal_sum = $signed({2'b00, target_i}) + margin_scaled;

  always_comb begin
    if (goal_sum < 0) begin
      goal_d = '0;
    end else if (goal_sum > $signed({2'b00, RefMax})) begin
      goal_d = RefMax;
    end else begin
      goal_d = goal_sum[RefW-1:0];
    end
  end

  // Step a value toward a target without passing it, from its precomputed rise and fall
  function automatic ref_t step_toward(ref_t value, ref_t target, logic [UpW-1:0] rise,
                                       logic signed [DownW-1:0] fall);
    if (value < target) begin
      return (rise >= UpW'(target)) ? target : rise[RefW-1:0];
    end else if (value > target) begin
      return (fall <= $signed(DownW'(target))) ? target : fall[RefW-1:0];
    end
    return value;
  endfunction

  // One step toward the goal, or toward 0 in soft stop
  assign level_toward  = step_toward(level_q, goal_q, level_up_q, level_down_q);

  assign level_stopped = (level_stop_q < 0) ? '0 : level_stop_q[RefW-1:0];
  assign start_level   = (start_i < goal_q) ? start_i : goal_q;

  always_comb begin
    level_d = level_q;
    if (clear_i) begin
      level_d = '0;
    end else if (start_load_i) begin
      level_d = start_level;
    end else if (master_start_i && slew_stop_i) begin
      level_d = level_stopped;
    end else if (master_start_i && slew_run_i) begin
      level_d = level_toward;
    end
  end

  // Reference target: level, limited by the tracking code. The compare is made a clock early on
  // the next level, which keeps it out of the slew.
  assign vref_tracked = track_sel_q ? track_q : level_q;

  // Slew of vref per clean sample, (1/16 + 1/64 + 1/128) of the step plus 1, just over a twelfth
  assign fall_slew = slew_stop_i ? stop_slew_q : rise_slew_q;

  // Move vref toward its target by one slew at every clean sample, with tracking as well. A
  // whole step at the master period start would kick the error of one grid sample only, so the
  // phase that takes that sample would get the extra on-time in every period of the ramp.
  assign vref_slewed = step_toward(vref_q, vref_tracked, vref_rise_q, vref_fall_q);

  always_comb begin
    vref_d = vref_q;
    if (clear_i) begin
      vref_d = '0;
    end else if (ref_load_i) begin
      vref_d = vref_tracked;
    end else if (!vref_moved_q && sample_i && ref_update_i) begin
      vref_d = vref_slewed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      goal_q       <= '0;
      level_q      <= '0;
      vref_q       <= '0;
      level_up_q   <= '0;
      level_down_q <= '0;
      level_stop_q <= '0;
      track_q      <= '0;
      track_sel_q  <= 1'b0;
      rise_part_q  <= '0;
      stop_part_q  <= '0;
      rise_slew_q  <= '0;
      stop_slew_q  <= '0;
      vref_rise_q  <= '0;
      vref_fall_q  <= '0;
      vref_moved_q <= 1'b0;
    end else begin
      goal_q       <= goal_d;
      level_q      <= level_d;
      vref_q       <= vref_d;

      // Precompute the steps, which the slow ramp leaves a clock to settle
      level_up_q   <= UpW'(level_q) + UpW'(ss_step_i);
      level_down_q <= $signed(DownW'(level_q)) - $signed(DownW'(ss_step_i));
      level_stop_q <= $signed(DownW'(level_q)) - $signed(DownW'(stop_step_i));
      rise_part_q  <= (ss_step_i >> 4) + (ss_step_i >> 6);
      stop_part_q  <= (stop_step_i >> 4) + (stop_step_i >> 6);
      rise_slew_q  <= rise_part_q + (ss_step_i >> 7) + 1'b1;
      stop_slew_q  <= stop_part_q + (stop_step_i >> 7) + 1'b1;
      vref_rise_q  <= UpW'(vref_q) + UpW'(rise_slew_q);
      vref_fall_q  <= $signed(DownW'(vref_q)) - $signed(DownW'(fall_slew));
      vref_moved_q <= vref_d != vref_q;

      // Sample the tracking input
      track_q      <= {track_code_i, {RefFracW{1'b0}}};
      track_sel_q  <= track_en_i && track_valid_i && {track_code_i, {RefFracW{1'b0}}} < level_d;
    end
  end

  assign vref_o    = vref_q;
  assign at_goal_o = level_q == goal_q;
  assign at_zero_o = level_q == '0;

  `QD_ASSERT_NEXT(SeqLevelStep_A, !(master_start_i || start_load_i || clear_i), level_q == $past
                  (level_q))
  `QD_ASSERT_NEXT(SeqVrefStep_A, !(sample_i || ref_load_i || clear_i), vref_q == $past(vref_q))
  `QD_ASSERT_NEXT(
      SeqVrefSlewUp_A,
      !vref_moved_q && sample_i && ref_update_i && !clear_i && !ref_load_i && vref_q <= vref_tracked,
      vref_q <= $past(vref_tracked) && vref_q >= $past(vref_q))
  `QD_ASSERT_NEXT(
      SeqVrefSlewDown_A,
      !vref_moved_q && sample_i && ref_update_i && !clear_i && !ref_load_i && vref_q >= vref_tracked,
      vref_q >= $past(vref_tracked) && vref_q <= $past(vref_q))
  `QD_ASSERT_NEXT(
      SeqLevelNoOvershoot_A,
      master_start_i && slew_run_i && !slew_stop_i && !clear_i && !start_load_i && level_q <= goal_q,
      level_q <= $past(goal_q))
  `QD_ASSERT_NEXT(
      SeqLevelNoUndershoot_A,
      master_start_i && slew_run_i && !slew_stop_i && !clear_i && !start_load_i && level_q >= goal_q,
      level_q >= $past(goal_q))
  `QD_ASSERT_NEXT(SeqVrefStepUp_A, !clear_i && !ref_load_i, vref_q <= $past(vref_q)
                  || UpW'(vref_q) <= $past(vref_rise_q))
  // The step is precomputed, so it is the one of the clock before the master start
  `QD_ASSERT_NEXT(SeqLevelStepUp_A, !clear_i && !start_load_i && !$past(clear_i) && !$past
                  (start_load_i), UpW'(level_q) <= UpW'($past(level_q)) + UpW'($past(ss_step_i, 2)))

endmodule
