// Candidate bound and sample-window check

`include "qd_assert.svh"

module qd_offset_check
  import qd_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  offset_t     [NumPhases-1:0] offsets_i,
    input  phase_mask_t                 moved_i,
    input  offset_t     [NumPhases-1:0] bank_i,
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
  localparam int unsigned CountW = $clog2(CheckClocks);
  localparam int unsigned NumPhasePairs = NumPhases * (NumPhases - 1) / 2;
  localparam int unsigned NumEdgePairs = 4;
  localparam int unsigned NumSteps = NumPhasePairs * NumEdgePairs;
  localparam int unsigned StepW = $clog2(NumSteps);
  localparam dead_t DeadMin = 8'd16;
  localparam logic [CountW-1:0] CountDone = CountW'(CheckClocks - 1);

  // Issue clocks of the placement and the pair steps
  localparam logic [CountW-1:0] PlaceFirst = CountW'(1);
  localparam logic [CountW-1:0] PlaceLast = CountW'(NumPhases);
  localparam logic [CountW-1:0] PairFirst = CountW'(16);
  localparam logic [CountW-1:0] PairLast = CountW'(16 + NumSteps - 1);

  typedef logic [PosW-1:0] pos_t;
  typedef logic signed [DistW-1:0] dist_t;

  // Phase pair of each step, a below b
  typedef struct packed {
    logic [PhaseIdxW-1:0] a;
    logic [PhaseIdxW-1:0] b;
  } phase_pair_t;

  typedef phase_pair_t [NumPhasePairs-1:0] pair_table_t;

  function automatic pair_table_t pair_table();
    pair_table_t table_value;
    int index;
    index = 0;
    for (int a = 0; a < NumPhases; a++) begin
      for (int b = a + 1; b < NumPhases; b++) begin
        table_value[index].a = PhaseIdxW'(a);
        table_value[index].b = PhaseIdxW'(b);
        index++;
      end
    end
    return table_value;
  endfunction

  localparam pair_table_t PairTable = pair_table();

  function automatic pos_t dead_floor(dead_t dead);
    return (dead < DeadMin) ? pos_t'(DeadMin) : pos_t'(dead);
  endfunction

  function automatic pos_t wrap_high(pos_t value, pos_t span);
    return (value >= span) ? value - span : value;
  endfunction

  function automatic pos_t wrap_low(dist_t value, pos_t span);
    return value[DistW-1] ? pos_t'(value + dist_t'(span)) : pos_t'(value);
  endfunction

  // Inputs held for the check
  logic                        busy_q;
  logic        [   CountW-1:0] count_q;
  offset_t     [NumPhases-1:0] offsets_q;
  phase_mask_t                 moved_q;
  offset_t     [NumPhases-1:0] bank_q;
  offset_t                     bound_q;
  phase_mask_t                 edges_q;
  period_t                     period_q;
  on_time_t    [NumPhases-1:0] on_time_q;
  pwm_mode_e                   mode_q;
  pos_t                        lead16_q;
  pos_t                        span_q;
  pos_t                        low_rise_q;
  pos_t                        low_fall_q;
  pos_t                        high_rise_q;
  pos_t                        high_fall_q;
  pos_t                        merge16_q;
  pos_t                        merge_high_q;
  logic                        fail_q;

  // Placement pipeline
  logic        [PhaseIdxW-1:0] place_phase_q;
  logic                        place_1q;
  logic        [PhaseIdxW-1:0] place_phase_1q;
  logic        [  PeriodW-1:0] start_1q;
  pos_t                        rel_1q;
  on_time_t                    on_1q;
  logic                        bound_check_1q;
  offset_t                     bound_diff_1q;
  logic                        place_2q;
  logic        [PhaseIdxW-1:0] place_phase_2q;
  pos_t                        rise_raw_2q;
  on_time_t                    on_2q;
  logic                        place_3q;
  logic        [PhaseIdxW-1:0] place_phase_3q;
  pos_t                        rise_3q;
  on_time_t                    on_3q;
  logic                        place_4q;
  logic        [PhaseIdxW-1:0] place_phase_4q;
  pos_t                        fall_raw_4q;
  dist_t                       valley_raw_4q;
  logic                        place_5q;
  logic        [PhaseIdxW-1:0] place_phase_5q;
  pos_t                        fall_5q;
  dist_t                       peak_raw_5q;

  // Edges and sampling instants of every phase
  pos_t        [NumPhases-1:0] rise_q;
  pos_t        [NumPhases-1:0] fall_q;
  pos_t        [NumPhases-1:0] valley_q;
  pos_t        [NumPhases-1:0] peak_q;

  // Pair pipeline
  logic        [    StepW-1:0] step_q;
  logic                        pair_1q;
  logic                        pair_rise_1q;
  logic                        pair_other_rise_1q;
  dist_t                       apart_raw_1q;
  dist_t                       own_raw_1q;
  dist_t                       other_raw_1q;
  logic                        pair_2q;
  logic                        pair_rise_2q;
  logic                        pair_other_rise_2q;
  pos_t                        apart_2q;
  pos_t                        own_2q;
  pos_t                        other_2q;

  // Hold the inputs and count the check clocks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      count_q      <= '0;
      offsets_q    <= '0;
      moved_q      <= '0;
      bank_q       <= '0;
      bound_q      <= '0;
      edges_q      <= '0;
      period_q     <= '0;
      on_time_q    <= '0;
      mode_q       <= ModeTrailing;
      lead16_q     <= '0;
      span_q       <= '0;
      low_rise_q   <= '0;
      low_fall_q   <= '0;
      high_rise_q  <= '0;
      high_fall_q  <= '0;
      merge16_q    <= '0;
      merge_high_q <= '0;
    end else begin
      if (start_i) begin
        busy_q <= 1'b1;
        count_q <= CountW'(1);
        offsets_q <= offsets_i;
        moved_q <= moved_i;
        bank_q <= bank_i;
        bound_q <= bound_i;
        period_q <= period_i;
        on_time_q <= on_time_i;
        mode_q <= mode_i;
        lead16_q <= {4'b0000, lead_i, 4'b0000};
        span_q <= pos_t'({period_i, 4'b0000});
        low_rise_q <= pos_t'({({1'b0, own_after_i} + {1'b0, guard_i}), 4'b0000});
        low_fall_q <= pos_t'({({1'b0, own_after_i} + {1'b0, guard_i}), 4'b0000}) + dead_floor(
            dead_fall_i
        );
        high_rise_q <= pos_t'({period_i, 4'b0000}) -
            pos_t'({({1'b0, own_before_i} + {1'b0, guard_i}), 4'b0000}) -
            dead_floor(
            dead_rise_i
        );
        high_fall_q <= pos_t'({period_i, 4'b0000}) -
            pos_t'({({1'b0, own_before_i} + {1'b0, guard_i}), 4'b0000});
        merge16_q <= (guard_i >= 8'(IphReqSpacing)) ? '0 :
            pos_t'({(8'(IphReqSpacing) - guard_i), 4'b0000});
        merge_high_q <= pos_t'({period_i, 4'b0000}) - ((guard_i >= 8'(IphReqSpacing)) ? '0 :
            pos_t'({(8'(IphReqSpacing) - guard_i), 4'b0000}));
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

  // Step through the phases, then through the phase and edge pairs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_phase_q <= '0;
      step_q        <= '0;
    end else if (start_i) begin
      place_phase_q <= '0;
      step_q        <= '0;
    end else begin
      if (busy_q && (count_q >= PlaceFirst) && (count_q <= PlaceLast)) begin
        place_phase_q <= place_phase_q + PhaseIdxW'(1);
      end
      if (busy_q && (count_q >= PairFirst) && (count_q <= PairLast)) begin
        step_q <= step_q + StepW'(1);
      end
    end
  end

  // Place the turn-on as the DPWM does, and take the bound distance
  logic [OffsetW+PeriodW-1:0] scaled;
  logic                       unused_scaled;

  assign scaled = offsets_q[place_phase_q] * period_q;
  assign unused_scaled = ^scaled[OffsetW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_1q       <= 1'b0;
      place_phase_1q <= '0;
      start_1q       <= '0;
      rel_1q         <= '0;
      on_1q          <= '0;
      bound_check_1q <= 1'b0;
      bound_diff_1q  <= '0;
    end else begin
      place_1q       <= busy_q && (count_q >= PlaceFirst) && (count_q <= PlaceLast);
      place_phase_1q <= place_phase_q;
      start_1q       <= scaled[OffsetW+PeriodW-1:OffsetW];
      on_1q          <= on_time_q[place_phase_q];
      case (mode_q)
        ModeLeading: rel_1q <= span_q - pos_t'(on_time_q[place_phase_q]);
        ModeDual: rel_1q <= pos_t'({period_q, 3'b000}) - pos_t'(on_time_q[place_phase_q] >> 1);
        default: rel_1q <= '0;
      endcase
      bound_check_1q <= busy_q && (count_q >= PlaceFirst) && (count_q <= PlaceLast) &&
          moved_q[place_phase_q];
      bound_diff_1q <= offsets_q[place_phase_q] - bank_q[place_phase_q];
    end
  end

  // Edges, then the instants a lead ahead of them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_2q       <= 1'b0;
      place_phase_2q <= '0;
      rise_raw_2q    <= '0;
      on_2q          <= '0;
      place_3q       <= 1'b0;
      place_phase_3q <= '0;
      rise_3q        <= '0;
      on_3q          <= '0;
      place_4q       <= 1'b0;
      place_phase_4q <= '0;
      fall_raw_4q    <= '0;
      valley_raw_4q  <= '0;
      place_5q       <= 1'b0;
      place_phase_5q <= '0;
      fall_5q        <= '0;
      peak_raw_5q    <= '0;
      rise_q         <= '0;
      fall_q         <= '0;
      valley_q       <= '0;
      peak_q         <= '0;
    end else begin
      place_2q       <= place_1q;
      place_phase_2q <= place_phase_1q;
      rise_raw_2q    <= pos_t'({start_1q, 4'b0000}) + rel_1q;
      on_2q          <= on_1q;

      place_3q       <= place_2q;
      place_phase_3q <= place_phase_2q;
      rise_3q        <= wrap_high(rise_raw_2q, span_q);
      on_3q          <= on_2q;

      place_4q       <= place_3q;
      place_phase_4q <= place_phase_3q;
      fall_raw_4q    <= rise_3q + pos_t'(on_3q);
      valley_raw_4q  <= dist_t'(rise_3q) - dist_t'(lead16_q);
      if (place_3q) begin
        rise_q[place_phase_3q] <= rise_3q;
      end

      place_5q       <= place_4q;
      place_phase_5q <= place_phase_4q;
      fall_5q        <= wrap_high(fall_raw_4q, span_q);
      peak_raw_5q    <= dist_t'(wrap_high(fall_raw_4q, span_q)) - dist_t'(lead16_q);
      if (place_4q) begin
        valley_q[place_phase_4q] <= wrap_low(valley_raw_4q, span_q);
      end

      if (place_5q) begin
        fall_q[place_phase_5q] <= fall_5q;
        peak_q[place_phase_5q] <= wrap_low(peak_raw_5q, span_q);
      end
    end
  end

  // Select the edges of one phase pair and edge pair
  phase_pair_t       pair;
  logic        [1:0] edge_pair;
  logic              pair_now;
  logic              pair_checked;
  pos_t              own_edge;
  pos_t              own_instant;
  pos_t              other_edge;
  pos_t              other_instant;

  always_comb begin
    pair = PairTable[step_q[StepW-1:2]];
    edge_pair = step_q[1:0];
    pair_now = busy_q && (count_q >= PairFirst) && (count_q <= PairLast);
    pair_checked = edges_q[pair.a] && edges_q[pair.b] && (moved_q[pair.a] != moved_q[pair.b]);
    own_edge = edge_pair[1] ? fall_q[pair.a] : rise_q[pair.a];
    own_instant = edge_pair[1] ? peak_q[pair.a] : valley_q[pair.a];
    other_edge = edge_pair[0] ? fall_q[pair.b] : rise_q[pair.b];
    other_instant = edge_pair[0] ? peak_q[pair.b] : valley_q[pair.b];
  end

  // Distances of each instant from the other edge, and of the edges themselves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_1q            <= 1'b0;
      pair_rise_1q       <= 1'b0;
      pair_other_rise_1q <= 1'b0;
      apart_raw_1q       <= '0;
      own_raw_1q         <= '0;
      other_raw_1q       <= '0;
      pair_2q            <= 1'b0;
      pair_rise_2q       <= 1'b0;
      pair_other_rise_2q <= 1'b0;
      apart_2q           <= '0;
      own_2q             <= '0;
      other_2q           <= '0;
    end else begin
      pair_1q            <= pair_now && pair_checked;
      pair_rise_1q       <= !edge_pair[1];
      pair_other_rise_1q <= !edge_pair[0];
      apart_raw_1q       <= dist_t'(other_edge) - dist_t'(own_edge);
      own_raw_1q         <= dist_t'(other_instant) - dist_t'(own_edge);
      other_raw_1q       <= dist_t'(own_instant) - dist_t'(other_edge);

      pair_2q            <= pair_1q;
      pair_rise_2q       <= pair_rise_1q;
      pair_other_rise_2q <= pair_other_rise_1q;
      apart_2q           <= wrap_low(apart_raw_1q, span_q);
      own_2q             <= wrap_low(own_raw_1q, span_q);
      other_2q           <= wrap_low(other_raw_1q, span_q);
    end
  end

  // Judge one pair per clock and collect the verdict
  function automatic logic in_window(logic rise, pos_t distance, pos_t low_rise, pos_t high_rise,
                                     pos_t low_fall, pos_t high_fall);
    if (rise) begin
      return (distance <= low_rise) || (distance >= high_rise);
    end
    return (distance <= low_fall) || (distance >= high_fall);
  endfunction

  logic apart;
  logic near;
  logic bound_fail;

  always_comb begin
    apart = (apart_2q >= merge16_q) && (apart_2q <= merge_high_q);
    near = in_window(pair_rise_2q, own_2q, low_rise_q, high_rise_q, low_fall_q, high_fall_q) ||
        in_window(pair_other_rise_2q, other_2q, low_rise_q, high_rise_q, low_fall_q, high_fall_q);
    if (bound_diff_1q[OffsetW-1]) begin
      bound_fail = ((OffsetW + 1)'(0) - {1'b1, bound_diff_1q}) > {1'b0, bound_q};
    end else begin
      bound_fail = {1'b0, bound_diff_1q} > {1'b0, bound_q};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q <= 1'b0;
    end else if (start_i) begin
      fail_q <= step_zero_i;
    end else if ((bound_check_1q && bound_fail) || (pair_2q && apart && near)) begin
      fail_q <= 1'b1;
    end
  end

  assign done_o = busy_q && (count_q == CountDone);
  assign pass_o = !fail_q;

  `QD_ASSERT(StartIdle_A, start_i |-> !busy_q)
  `QD_ASSERT(PairsBeforeDone_A, done_o |-> !(pair_1q || pair_2q || place_5q))
  `QD_ASSERT_KNOWN(DoneKnown_A, done_o)

endmodule
