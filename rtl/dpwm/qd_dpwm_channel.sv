// DPWM channel

`include "qd_assert.svh"

module qd_dpwm_channel
  import qd_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  qd_time_t                    now_i,
    input  qd_time_t                    now_next_i,
    input  pwm_mode_e                   mode_i,
    input  dead_t                       dead_rise_i,
    input  dead_t                       dead_fall_i,
    input  min_time_t                   min_on_i,
    input  min_time_t                   min_off_i,
    input  min_time_t                   leb_i,
    input  logic                        phase_en_i,
    input  logic                        active_i,
    input  due_tag_t                    due_i,
    input  logic                        kill_i,
    input  logic                        cbc_i,
    input  logic                        force_on_i,
    input  logic                        force_off_i,
    input  logic                        de_i,
    input  logic                        zero_cross_i,
    input  logic                        rearm_i,
    input  duty_t                       next_duty_i,
    input  tag_t                        next_tag_i,
    input  logic                        next_write_i,
    input  logic                        update_i,
    input  logic                        period_start_i,
    input  qd_time_t                    boundary_i,
    input  period_t                     period_i,
    input  logic          [PeriodW+1:0] length_i,
    output logic                        hs_o,
    output logic                        ls_o,
    output fine_t                       hs_fine_o,
    output fine_t                       ls_fine_o,
    output logic                        drv_en_o,
    output phase_timing_t               timing_o,
    output duty_t                       duty_o,
    output logic                        missed_o,
    output logic                        armed_o
);

  localparam min_time_t PulseMin = min_time_t'(32);
  localparam int unsigned LengthW = PeriodW + 2;
  localparam int unsigned ProductW = DutyW + LengthW;
  localparam int unsigned OnShift = DutyW - FineW;
  localparam int unsigned OnRawW = ProductW - OnShift;

  typedef logic [LengthW-1:0] length_t;
  typedef logic [OnRawW-1:0] on_raw_t;
  localparam min_time_t OffMinReset = min_time_t'(2 * 16 + 32);

  // Channel state
  dpwm_arm_e                    arm_q;
  dpwm_arm_e                    arm_d;
  logic                         armed;
  logic                         active;
  logic                         commit;
  logic                         shed;
  logic                         running_q;
  logic                         running;
  logic                         drv_en_q;
  logic                         hs;
  logic                         ls;

  // Duty in use
  duty_t                        duty_use_q;
  logic                         missed;
  logic                         missed_q;

  // Period parameters, widened at the update point
  pwm_mode_e                    mode_q;
  dead_t                        dead_rise_eff;
  dead_t                        dead_fall_eff;
  min_time_t                    on_min_eff;
  min_time_t                    off_min_eff;
  min_time_t                    off_floor;
  dead_t                        dead_rise_q;
  dead_t                        dead_fall_q;
  min_time_t                    on_min_q;
  min_time_t                    off_min_q;
  min_time_t                    blank_q;

  // Schedule pipeline
  logic                         s1_valid_q;
  qd_time_t                     s1_boundary_q;
  period_t                      s1_period_q;
  length_t                      s1_length_q;
  logic                         s2_valid_q;
  logic          [ProductW-1:0] s2_product_q;
  on_time_t                     s2_on_max_q;
  logic                         s2_zero_q;
  qd_fine_time_t                s2_start_q;
  qd_fine_time_t                s2_end_q;
  qd_fine_time_t                s2_mid_q;
  on_raw_t                      on_raw;
  on_time_t                     on_cut;
  logic                         s3_valid_q;
  on_time_t                     s3_on_q;
  qd_fine_time_t                s3_start_q;
  qd_fine_time_t                s3_end_q;
  qd_fine_time_t                s3_mid_q;
  qd_fine_time_t                rise_placed;
  qd_fine_time_t                fall_placed;
  logic                         s4_valid_q;
  logic                         s4_pulse_q;
  qd_fine_time_t                s4_rise_q;
  qd_fine_time_t                s4_fall_q;
  logic                         delay;
  logic                         s5_valid_q;
  logic                         s5_pulse_q;
  qd_fine_time_t                s5_rise_q;
  qd_fine_time_t                s5_fall_q;
  logic                         push;
  logic                         keep;
  logic                         room;
  qd_fine_time_t                push_ls_fall;
  qd_fine_time_t                push_ls_rise;

  // Latest scheduled turn-off
  qd_fine_time_t                fall_last_q;
  logic                         fall_last_valid_q;
  qd_fine_time_t                ls_rise_last_q;
  qd_fine_time_t                rise_after_off_q;
  qd_fine_time_t                rise_after_ls_q;
  qd_fine_time_t                rise_earliest_q;
  qd_fine_time_t                fall_earliest_q;
  qd_time_t                     fall_last_age;

  // Unscaled on-time for the checks
  logic          [ProductW-1:0] on_ideal;

  // Timing bus
  logic                         edges_valid_q;
  qd_fine_time_t                next_rise_q;
  qd_fine_time_t                next_fall_q;
  on_time_t                     on_time_q;

  // Arm and run
  assign active = active_i && phase_en_i;
  assign armed = (arm_q == ArmArmed);
  assign commit = update_i && armed && active && !kill_i;
  assign shed = running_q && !active && !kill_i;

  // Let the gates see a shed in the clock it arrives
  assign running = running_q && active;

  always_comb begin
    arm_d = arm_q;
    if (kill_i) begin
      arm_d = ArmKilled;
    end else if ((arm_q == ArmKilled) && rearm_i) begin
      arm_d = ArmRearmed;
    end else if ((arm_q == ArmRearmed) && next_write_i) begin
      arm_d = ArmArmed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q     <= ArmArmed;
      running_q <= 1'b0;
      drv_en_q  <= 1'b0;
    end else begin
      arm_q <= arm_d;
      if (kill_i || !active) begin
        running_q <= 1'b0;
      end else if (commit) begin
        running_q <= 1'b1;
      end
      drv_en_q <= !kill_i && armed && (active || hs || ls);
    end
  end

  // Load the duty and count a missed update
  assign missed = commit && due_i.valid && $signed(next_tag_i - due_i.tag) < 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      duty_use_q <= '0;
      missed_q   <= 1'b0;
    end else begin
      missed_q <= missed;
      if (kill_i) begin
        duty_use_q <= '0;
      end else if (commit && !missed) begin
        duty_use_q <= next_duty_i;
      end
    end
  end

  // Widen the period parameters
  assign dead_rise_eff = dead_time_effective(dead_rise_i);
  assign dead_fall_eff = dead_time_effective(dead_fall_i);
  assign on_min_eff = (min_on_i < PulseMin) ? PulseMin : min_on_i;
  assign off_floor = min_time_t'(dead_rise_eff) + min_time_t'(dead_fall_eff) + PulseMin;
  assign off_min_eff = (min_off_i < off_floor) ? off_floor : min_off_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q      <= ModeTrailing;
      dead_rise_q <= DeadTimeMin;
      dead_fall_q <= DeadTimeMin;
      on_min_q    <= PulseMin;
      off_min_q   <= OffMinReset;
      blank_q     <= PulseMin;
    end else if (update_i) begin
      mode_q      <= mode_i;
      dead_rise_q <= dead_rise_eff;
      dead_fall_q <= dead_fall_eff;
      on_min_q    <= on_min_eff;
      off_min_q   <= off_min_eff;
      blank_q     <= (leb_i < on_min_eff) ? on_min_eff : leb_i;
    end
  end

  // Multiply the duty by the length and form the bases
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q    <= 1'b0;
      s1_boundary_q <= '0;
      s1_period_q   <= '0;
      s1_length_q   <= '0;
      s2_valid_q    <= 1'b0;
      s2_product_q  <= '0;
      s2_on_max_q   <= '0;
      s2_zero_q     <= 1'b1;
      s2_start_q    <= '0;
      s2_end_q      <= '0;
      s2_mid_q      <= '0;
    end else begin
      s1_valid_q <= commit;
      if (commit) begin
        s1_boundary_q <= boundary_i;
        s1_period_q   <= period_i;
        s1_length_q   <= length_i;
      end
      s2_valid_q <= s1_valid_q && active && !kill_i;
      if (s1_valid_q) begin
        s2_product_q <= ProductW'(duty_use_q) * ProductW'(s1_length_q);
        s2_on_max_q  <= on_time_t'({s1_period_q, 4'b0000}) - on_time_t'(off_min_q);
        s2_zero_q    <= (duty_use_q == '0);
        s2_start_q   <= {s1_boundary_q, 4'b0000};
        s2_end_q     <= {s1_boundary_q + qd_time_t'(s1_period_q), 4'b0000};
        s2_mid_q     <= {s1_boundary_q, 4'b0000} + qd_fine_time_t'({s1_period_q, 3'b000});
      end
    end
  end

  // Clamp the on-time
  assign on_raw = on_raw_t'(s2_product_q >> OnShift);
  assign on_cut = (on_raw > on_raw_t'(s2_on_max_q)) ? s2_on_max_q : on_time_t'(on_raw);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_on_q    <= '0;
      s3_start_q <= '0;
      s3_end_q   <= '0;
      s3_mid_q   <= '0;
    end else begin
      s3_valid_q <= s2_valid_q && active && !kill_i;
      if (s2_valid_q) begin
        if (s2_zero_q) begin
          s3_on_q <= '0;
        end else if (on_cut < on_time_t'(on_min_q)) begin
          s3_on_q <= on_time_t'(on_min_q);
        end else begin
          s3_on_q <= on_cut;
        end
        s3_start_q <= s2_start_q;
        s3_end_q   <= s2_end_q;
        s3_mid_q   <= s2_mid_q;
      end
    end
  end

  // Place the pulse in the period
  always_comb begin
    case (mode_q)
      ModeLeading: begin
        rise_placed = s3_end_q - qd_fine_time_t'(s3_on_q);
        fall_placed = s3_end_q;
      end
      ModeDual: begin
        rise_placed = s3_mid_q - qd_fine_time_t'(s3_on_q[OnTimeW-1:1]);
        fall_placed = s3_mid_q + qd_fine_time_t'(s3_on_q[OnTimeW-1:1]) +
            qd_fine_time_t'(s3_on_q[0]);
      end
      default: begin
        rise_placed = s3_start_q;
        fall_placed = s3_start_q + qd_fine_time_t'(s3_on_q);
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_pulse_q <= 1'b0;
      s4_rise_q  <= '0;
      s4_fall_q  <= '0;
    end else begin
      s4_valid_q <= s3_valid_q && active && !kill_i;
      if (s3_valid_q) begin
        s4_pulse_q <= (s3_on_q != '0);
        s4_rise_q  <= rise_placed;
        s4_fall_q  <= fall_placed;
      end
    end
  end

  // Delay a turn-on that comes too soon after the last turn-off
  assign delay = fall_last_valid_q && ($signed(s4_rise_q - rise_earliest_q) < 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
      s5_pulse_q <= 1'b0;
      s5_rise_q  <= '0;
      s5_fall_q  <= '0;
    end else begin
      s5_valid_q <= s4_valid_q && active && !kill_i;
      if (s4_valid_q) begin
        s5_pulse_q <= s4_pulse_q;
        if (delay) begin
          s5_rise_q <= rise_earliest_q;
          s5_fall_q <= ($signed(s4_fall_q - fall_earliest_q) < 0) ? fall_earliest_q : s4_fall_q;
        end else begin
          s5_rise_q <= s4_rise_q;
          s5_fall_q <= s4_fall_q;
        end
      end
    end
  end

  // Derive the low-side edges and queue the period
  assign keep          = s5_valid_q && active && !kill_i;
  assign push          = keep && s5_pulse_q && room;
  assign push_ls_fall  = s5_rise_q - qd_fine_time_t'(dead_rise_q);
  assign push_ls_rise  = s5_fall_q + qd_fine_time_t'(dead_fall_q);

  // Track the latest scheduled turn-off
  assign fall_last_age = now_i - fall_last_q[FineTimeW-1:FineW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fall_last_q       <= '0;
      fall_last_valid_q <= 1'b0;
      ls_rise_last_q    <= '0;
      rise_after_off_q  <= '0;
      rise_after_ls_q   <= '0;
      rise_earliest_q   <= '0;
      fall_earliest_q   <= '0;
    end else begin
      // A dead-time change can put the previous LS turn-on late, so the turn-on also waits for it
      rise_after_off_q <= fall_last_q + qd_fine_time_t'(off_min_q);
      rise_after_ls_q <= ls_rise_last_q + qd_fine_time_t'(dead_rise_q) + qd_fine_time_t'(PulseMin);
      rise_earliest_q <= ($signed(
          rise_after_ls_q - rise_after_off_q
      ) > 0) ? rise_after_ls_q : rise_after_off_q;
      fall_earliest_q <= rise_earliest_q + qd_fine_time_t'(on_min_q);
      if (kill_i) begin
        fall_last_valid_q <= 1'b0;
      end else if (push) begin
        fall_last_q       <= s5_fall_q;
        ls_rise_last_q    <= push_ls_rise;
        fall_last_valid_q <= 1'b1;
      end else if ($signed(fall_last_age) >= $signed(qd_time_t'(1024))) begin
        fall_last_valid_q <= 1'b0;
      end
    end
  end

  // Publish the schedule on the timing bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_valid_q <= 1'b0;
      next_rise_q   <= '0;
      next_fall_q   <= '0;
      on_time_q     <= '0;
    end else begin
      if (kill_i || shed) begin
        edges_valid_q <= 1'b0;
        on_time_q     <= '0;
      end else if (keep) begin
        edges_valid_q <= push;
        if (push) begin
          next_rise_q <= s5_rise_q;
          next_fall_q <= s5_fall_q;
          on_time_q   <= on_time_t'(s5_fall_q - s5_rise_q);
        end else begin
          on_time_q <= '0;
        end
      end
    end
  end

  qd_dpwm_gate u_gate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .now_i         (now_i),
      .now_next_i    (now_next_i),
      .kill_i        (kill_i),
      .cbc_i         (cbc_i),
      .force_on_i    (force_on_i && armed && active),
      .force_off_i   (force_off_i),
      .force_off_ls_i(force_off_i && running),
      .de_i          (de_i),
      .zero_cross_i  (zero_cross_i),
      .running_i     (running),
      .shed_i        (shed),
      .dead_rise_i   (dead_rise_q),
      .dead_fall_i   (dead_fall_q),
      .on_min_i      (on_min_q),
      .off_min_i     (off_min_q),
      .blank_i       (blank_q),
      .push_i        (push),
      .push_rise_i   (s5_rise_q),
      .push_fall_i   (s5_fall_q),
      .push_ls_fall_i(push_ls_fall),
      .push_ls_rise_i(push_ls_rise),
      .hs_o          (hs),
      .ls_o          (ls),
      .hs_fine_o     (hs_fine_o),
      .ls_fine_o     (ls_fine_o),
      .room_o        (room)
  );

  assign hs_o                     = hs;
  assign ls_o                     = ls;
  assign drv_en_o                 = drv_en_q;
  assign duty_o                   = duty_use_q;
  assign missed_o                 = missed_q;
  assign armed_o                  = armed;
  assign timing_o.run             = running_q;
  assign timing_o.period_start    = period_start_i;
  assign timing_o.update          = update_i;
  assign timing_o.next_rise_valid = edges_valid_q;
  assign timing_o.next_rise       = next_rise_q;
  assign timing_o.next_fall_valid = edges_valid_q;
  assign timing_o.next_fall       = next_fall_q;
  assign timing_o.on_time         = on_time_q;

  // Channel checks
  assign on_ideal                 = ProductW'(duty_use_q) * ProductW'(s1_length_q);

  `QD_ASSERT(ChannelArmKnown_A, arm_q inside {ArmArmed, ArmKilled, ArmRearmed})
  `QD_ASSERT_IMPL(ChannelPulseRoom_A, push, $signed(s5_fall_q - s5_rise_q) >= $signed
                  (qd_fine_time_t'(on_min_q)))
  `QD_ASSERT_IMPL(ChannelLeadRoom_A, push, $signed(push_ls_fall[FineTimeW-1:FineW] - now_next_i)
                  >= 2)
  `QD_ASSERT_NEXT(ChannelKillDisarms_A, kill_i, !armed && !running_q && (duty_use_q == '0))
  `QD_ASSERT_IMPL(ChannelRunNeedsArm_A, running_q, armed)
  `QD_ASSERT_IMPL(ChannelDrvEnGates_A, hs || ls, drv_en_q || $past(kill_i))
  `QD_ASSERT_IMPL(ChannelOnTimeScaled_A,
                  s3_valid_q && (s3_on_q > on_time_t'(on_min_q)) && (s3_on_q < s2_on_max_q),
                  (on_ideal >> OnShift) == ProductW'(s3_on_q))
  `QD_COVER(ChannelMissed_C, missed)
  `QD_COVER(ChannelDelay_C, s4_valid_q && delay)

endmodule
