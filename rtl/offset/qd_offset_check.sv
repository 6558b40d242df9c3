// Candidate bound and sample-window check

`include "qd_assert.svh"

module qd_offset_check
  import qd_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  offset_t     [NumPhases-1:0] offsets_i,
    input  logic        [PhaseIdxW-1:0] phase_i,
    input  offset_t                     bank_offset_i,
    input  offset_t                     bound_i,
    input  logic                        step_zero_i,
    input  phase_mask_t                 active_i,
    input  period_t                     period_i,
    input  on_time_t    [NumPhases-1:0] on_time_i,
    input  pwm_mode_e                   mode_i,
    input  logic        [          7:0] lead_i,
    input  logic        [          7:0] guard_i,
    input  logic        [          7:0] own_before_i,
    input  logic        [          7:0] own_after_i,
    input  dead_t                       dead_rise_i,
    input  dead_t                       dead_fall_i,
    output logic                        done_o,
    output logic                        pass_o
);

  localparam int unsigned PosW = 16;
  localparam int unsigned DistW = PosW + 1;
  localparam int unsigned NumPairs = 8;
  localparam int unsigned NumEdgePairs = 4;

  // Edge pair behind each instant check: rise-rise, rise-fall, fall-rise, fall-fall
  function automatic int unsigned pair_edges(int unsigned pair);
    case (pair)
      1, 6: return 1;
      3, 4: return 2;
      5, 7: return 3;
      default: return 0;
    endcase
  endfunction
  localparam int unsigned CountW = 4;
  localparam dead_t DeadMin = 8'd16;
  localparam logic [CountW-1:0] CountDone = CountW'(CheckClocks - 1);

  typedef logic [PosW-1:0] pos_t;
  typedef logic signed [DistW-1:0] dist_t;

  // Inputs held for the check
  logic                                          busy_q;
  logic        [   CountW-1:0]                   count_q;
  offset_t     [NumPhases-1:0]                   offsets_q;
  logic        [PhaseIdxW-1:0]                   phase_q;
  logic                                          bound_fail_q;
  logic                                          step_zero_q;
  phase_mask_t                                   edges_q;
  period_t                                       period_q;
  on_time_t    [NumPhases-1:0]                   on_time_q;
  pwm_mode_e                                     mode_q;
  pos_t                                          lead16_q;
  pos_t                                          before16_q;
  pos_t                                          after16_q;
  dead_t                                         dead_rise_q;
  pos_t                                          merge16_q;
  pos_t                                          merge_high_q;
  dead_t                                         dead_fall_q;
  offset_t                                       bank_offset_q;
  offset_t                                       bound_q;
  offset_t                                       bound_diff_q;
  logic        [       PosW:0]                   bound_neg_q;

  // Edge positions
  pos_t                                          span_q;
  pos_t                                          low_rise_q;
  pos_t                                          low_fall_q;
  pos_t                                          high_rise_q;
  pos_t                                          high_fall_q;
  logic        [NumPhases-1:0][     PeriodW-1:0] start_q;
  pos_t        [NumPhases-1:0]                   rise_raw_q;
  pos_t        [NumPhases-1:0]                   rel_q;
  pos_t        [NumPhases-1:0]                   rise_q;
  pos_t        [NumPhases-1:0]                   fall_raw_q;
  dist_t       [NumPhases-1:0]                   valley_raw_q;
  pos_t        [NumPhases-1:0]                   fall_q;
  pos_t        [NumPhases-1:0]                   valley_q;
  dist_t       [NumPhases-1:0]                   peak_raw_q;
  pos_t        [NumPhases-1:0]                   peak_q;
  pos_t        [NumPhases-1:0]                   rise_2q;
  pos_t        [NumPhases-1:0]                   fall_2q;
  pos_t        [NumPhases-1:0]                   valley_2q;

  // Stepped phase against the others
  pos_t                                          own_rise_q;
  pos_t                                          own_fall_q;
  pos_t                                          own_valley_q;
  pos_t                                          own_peak_q;
  pos_t        [NumPhases-1:0]                   rise_3q;
  pos_t        [NumPhases-1:0]                   fall_3q;
  pos_t        [NumPhases-1:0]                   valley_3q;
  pos_t        [NumPhases-1:0]                   peak_3q;
  phase_mask_t                                   others_q;
  dist_t       [NumPhases-1:0][    NumPairs-1:0] dist_raw_q;
  dist_t       [NumPhases-1:0][NumEdgePairs-1:0] apart_raw_q;
  pos_t        [NumPhases-1:0][NumEdgePairs-1:0] apart_q;
  pos_t        [NumPhases-1:0][    NumPairs-1:0] dist_q;
  phase_mask_t                                   others_2q;
  phase_mask_t                                   others_3q;
  phase_mask_t                                   hit_q;
  logic                                          fail_q;

  // Hold the inputs while the check runs
  // Distance of the candidate from its bank value, over two stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_diff_q <= '0;
      bound_neg_q  <= '0;
      bound_fail_q <= 1'b0;
    end else begin
      bound_diff_q <= offsets_q[phase_q] - bank_offset_q;
      bound_neg_q  <= (PosW + 1)'(0) - {1'b1, bound_diff_q};
      if (bound_diff_q[OffsetW-1]) begin
        bound_fail_q <= bound_neg_q > {1'b0, bound_q};
      end else begin
        bound_fail_q <= {1'b0, bound_diff_q} > {1'b0, bound_q};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      count_q       <= '0;
      offsets_q     <= '0;
      phase_q       <= '0;
      bank_offset_q <= '0;
      bound_q       <= '0;
      step_zero_q   <= 1'b0;
      edges_q       <= '0;
      period_q      <= '0;
      on_time_q     <= '0;
      mode_q        <= ModeTrailing;
      lead16_q      <= '0;
      before16_q    <= '0;
      after16_q     <= '0;
      dead_rise_q   <= '0;
      merge16_q     <= '0;
      dead_fall_q   <= '0;
    end else begin
      if (start_i) begin
        busy_q <= 1'b1;
        count_q <= CountW'(1);
        offsets_q <= offsets_i;
        phase_q <= phase_i;
        bank_offset_q <= bank_offset_i;
        bound_q <= bound_i;
        step_zero_q <= step_zero_i;
        period_q <= period_i;
        on_time_q <= on_time_i;
        mode_q <= mode_i;
        lead16_q <= {4'b0000, lead_i, 4'b0000};
        before16_q <= pos_t'({({1'b0, own_before_i} + {1'b0, guard_i}), 4'b0000});
        after16_q <= pos_t'({({1'b0, own_after_i} + {1'b0, guard_i}), 4'b0000});
        dead_rise_q <= (dead_rise_i < DeadMin) ? DeadMin : dead_rise_i;
        merge16_q     <= (guard_i >= 8'(IphReqSpacing)) ? '0 :
            pos_t'({(8'(IphReqSpacing) - guard_i), 4'b0000});
        dead_fall_q <= (dead_fall_i < DeadMin) ? DeadMin : dead_fall_i;
        for (int k = 0; k < NumPhases; k++) begin
          edges_q[k] <= active_i[k] && (on_time_i[k] != '0);
        end
      end else if (busy_q) begin
        count_q <= count_q + CountW'(1);
        if (count_q == CountDone) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // Place the turn-ons as the DPWM does
  logic [NumPhases-1:0][OffsetW+PeriodW-1:0] scaled;
  logic                                      unused_scaled;

  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      scaled[k] = offsets_q[k] * period_q;
    end
  end

  assign unused_scaled = ^scaled[0][OffsetW-1:0] ^ ^scaled[1][OffsetW-1:0] ^
      ^scaled[2][OffsetW-1:0] ^ ^scaled[3][OffsetW-1:0] ^ ^scaled[4][OffsetW-1:0] ^
      ^scaled[5][OffsetW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_q       <= '0;
      low_rise_q   <= '0;
      low_fall_q   <= '0;
      high_rise_q  <= '0;
      high_fall_q  <= '0;
      merge_high_q <= '0;
      start_q      <= '0;
      rise_raw_q   <= '0;
      rel_q        <= '0;
    end else begin
      span_q <= pos_t'({period_q, 4'b0000});
      low_rise_q <= after16_q;
      low_fall_q <= after16_q + pos_t'(dead_fall_q);
      high_rise_q <= pos_t'({period_q, 4'b0000}) - before16_q - pos_t'(dead_rise_q);
      high_fall_q <= pos_t'({period_q, 4'b0000}) - before16_q;
      merge_high_q <= pos_t'({period_q, 4'b0000}) - merge16_q;
      for (int k = 0; k < NumPhases; k++) begin
        start_q[k] <= scaled[k][OffsetW+PeriodW-1:OffsetW];
      end
      for (int k = 0; k < NumPhases; k++) begin
        case (mode_q)
          ModeLeading: rel_q[k] <= pos_t'({period_q, 4'b0000}) - pos_t'(on_time_q[k]);
          ModeDual: rel_q[k] <= pos_t'({period_q, 3'b000}) - pos_t'(on_time_q[k] >> 1);
          default: rel_q[k] <= '0;
        endcase
        rise_raw_q[k] <= pos_t'({start_q[k], 4'b0000}) + rel_q[k];
      end
    end
  end

  // Wrap the edges and instants into the master period
  function automatic pos_t wrap_high(pos_t value, pos_t span);
    return (value >= span) ? value - span : value;
  endfunction

  function automatic pos_t wrap_low(dist_t value, pos_t span);
    return value[DistW-1] ? pos_t'(value + dist_t'(span)) : pos_t'(value);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rise_q       <= '0;
      fall_raw_q   <= '0;
      valley_raw_q <= '0;
      fall_q       <= '0;
      valley_q     <= '0;
      rise_2q      <= '0;
      peak_raw_q   <= '0;
      peak_q       <= '0;
      fall_2q      <= '0;
      valley_2q    <= '0;
    end else begin
      for (int k = 0; k < NumPhases; k++) begin
        rise_q[k]       <= wrap_high(rise_raw_q[k], span_q);
        fall_raw_q[k]   <= rise_q[k] + pos_t'(on_time_q[k]);
        valley_raw_q[k] <= dist_t'(rise_q[k]) - dist_t'(lead16_q);
        fall_q[k]       <= wrap_high(fall_raw_q[k], span_q);
        valley_q[k]     <= wrap_low(valley_raw_q[k], span_q);
        rise_2q[k]      <= rise_q[k];
        peak_raw_q[k]   <= dist_t'(fall_q[k]) - dist_t'(lead16_q);
        peak_q[k]       <= wrap_low(peak_raw_q[k], span_q);
        fall_2q[k]      <= fall_q[k];
        valley_2q[k]    <= valley_q[k];
      end
    end
  end

  // Pick the stepped phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_rise_q   <= '0;
      own_fall_q   <= '0;
      own_valley_q <= '0;
      own_peak_q   <= '0;
      rise_3q      <= '0;
      fall_3q      <= '0;
      valley_3q    <= '0;
      peak_3q      <= '0;
      others_q     <= '0;
    end else begin
      own_rise_q   <= rise_2q[phase_q];
      own_fall_q   <= fall_2q[phase_q];
      own_valley_q <= valley_2q[phase_q];
      own_peak_q   <= peak_q[phase_q];
      rise_3q      <= rise_2q;
      fall_3q      <= fall_2q;
      valley_3q    <= valley_2q;
      peak_3q      <= peak_q;
      for (int k = 0; k < NumPhases; k++) begin
        others_q[k] <= edges_q[k] && edges_q[phase_q] && (PhaseIdxW'(k) != phase_q);
      end
    end
  end

  // Distances from every instant to every edge of the other phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_raw_q  <= '0;
      dist_q      <= '0;
      apart_raw_q <= '0;
      apart_q     <= '0;
      others_2q   <= '0;
      others_3q   <= '0;
      hit_q       <= '0;
      fail_q      <= 1'b0;
    end else begin
      for (int k = 0; k < NumPhases; k++) begin
        dist_raw_q[k][0] <= dist_t'(valley_3q[k]) - dist_t'(own_rise_q);
        dist_raw_q[k][1] <= dist_t'(peak_3q[k]) - dist_t'(own_rise_q);
        dist_raw_q[k][2] <= dist_t'(own_valley_q) - dist_t'(rise_3q[k]);
        dist_raw_q[k][3] <= dist_t'(own_peak_q) - dist_t'(rise_3q[k]);
        dist_raw_q[k][4] <= dist_t'(valley_3q[k]) - dist_t'(own_fall_q);
        dist_raw_q[k][5] <= dist_t'(peak_3q[k]) - dist_t'(own_fall_q);
        dist_raw_q[k][6] <= dist_t'(own_valley_q) - dist_t'(fall_3q[k]);
        dist_raw_q[k][7] <= dist_t'(own_peak_q) - dist_t'(fall_3q[k]);
        for (int p = 0; p < NumPairs; p++) begin
          dist_q[k][p] <= wrap_low(dist_raw_q[k][p], span_q);
        end
        apart_raw_q[k][0] <= dist_t'(own_rise_q) - dist_t'(rise_3q[k]);
        apart_raw_q[k][1] <= dist_t'(own_rise_q) - dist_t'(fall_3q[k]);
        apart_raw_q[k][2] <= dist_t'(own_fall_q) - dist_t'(rise_3q[k]);
        apart_raw_q[k][3] <= dist_t'(own_fall_q) - dist_t'(fall_3q[k]);
        for (int e = 0; e < NumEdgePairs; e++) begin
          apart_q[k][e] <= wrap_low(apart_raw_q[k][e], span_q);
        end
      end
      others_2q <= others_q;
      others_3q <= others_2q;
      for (int k = 0; k < NumPhases; k++) begin
        logic near;
        near = 1'b0;
        for (int p = 0; p < NumPairs; p++) begin
          logic apart;
          logic covered;
          apart = (apart_q[k][pair_edges(p)] >= merge16_q) &&
              (apart_q[k][pair_edges(p)] <= merge_high_q);
          if (p < NumPairs / 2) begin
            covered = (dist_q[k][p] <= low_rise_q) || (dist_q[k][p] >= high_rise_q);
          end else begin
            covered = (dist_q[k][p] <= low_fall_q) || (dist_q[k][p] >= high_fall_q);
          end
          if (apart && covered) begin
            near = 1'b1;
          end
        end
        hit_q[k] <= others_3q[k] && near;
      end
      fail_q <= bound_fail_q || step_zero_q || (hit_q != '0);
    end
  end

  assign done_o = busy_q && (count_q == CountDone);
  assign pass_o = !fail_q;

  `QD_ASSERT(StartIdle_A, start_i |-> !busy_q)
  `QD_ASSERT_KNOWN(DoneKnown_A, done_o)

endmodule
