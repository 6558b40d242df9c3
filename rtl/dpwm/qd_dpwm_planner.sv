// DPWM phase boundary planner

`include "qd_assert.svh"

module qd_dpwm_planner
  import qd_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic        [          7:0]              update_lead_i,
    input  offset_t     [NumPhases-1:0]              offset_i,
    input  qd_time_t                                 now_next_i,
    input  logic                                     wrap_i,
    input  logic                                     plan_i,
    input  logic                                     plan_ready_i,
    input  period_t                                  plan_period_i,
    input  period_t                                  plan_period_cur_i,
    input  logic                                     plan_setting_changed_i,
    input  qd_time_t                                 plan_master_i,
    output phase_mask_t                              update_o,
    output phase_mask_t                              period_start_o,
    output qd_time_t    [NumPhases-1:0]              boundary_o,
    output period_t     [NumPhases-1:0]              period_o,
    output logic        [NumPhases-1:0][PeriodW+1:0] length_o
);

  localparam int unsigned EntryDepth = 2;
  localparam int unsigned ProductW = OffsetW + PeriodW;
  localparam int unsigned SpanW = PeriodW + 2;
  localparam int unsigned LengthW = PeriodW + 2;
  localparam int unsigned LengthSumW = LengthW + 1;
  localparam logic [7:0] UpdateLeadMin = 8'd32;

  typedef logic signed [SpanW-1:0] span_t;
  typedef logic [LengthW-1:0] length_t;
  typedef logic signed [LengthSumW-1:0] length_sum_t;
  typedef logic signed [TimeW:0] check_sum_t;

  typedef struct packed {
    qd_time_t update;
    qd_time_t boundary;
    period_t  period;
    length_t  length;
    logic     changed;
  } plan_entry_t;

  // Sampled plan inputs
  offset_t     [NumPhases-1:0]                 offset_q;
  offset_t     [NumPhases-1:0]                 offset_prev_q;
  logic        [          7:0]                 lead_q;
  qd_time_t                                    lead_master_q;
  period_t                                     half_up_q;

  // Multiply sequence
  logic                                        seq_active_q;
  logic        [PhaseIdxW-1:0]                 seq_index_q;
  logic                                        product_valid_q;
  logic        [PhaseIdxW-1:0]                 product_index_q;
  logic        [ ProductW-1:0]                 product_q;
  length_sum_t                                 length_base;
  logic                                        length_changed;
  length_sum_t                                 length_base_q;
  logic                                        length_changed_q;
  length_sum_t                                 length_sum;
  length_t                                     length_new;
  period_t                                     start;
  span_t                                       span;
  logic                                        skip;
  logic                                        has_cur;
  period_t                                     start_cur;

  // Per-phase starts
  period_t     [NumPhases-1:0]                 start_cur_q;
  period_t     [NumPhases-1:0]                 start_next_q;
  phase_mask_t                                 has_cur_q;
  phase_mask_t                                 has_next_q;
  period_t     [NumPhases-1:0]                 start_last_q;
  phase_mask_t                                 prior_valid_q;

  // Per-phase entries and events
  plan_entry_t [NumPhases-1:0][EntryDepth-1:0] entry_q;
  logic        [NumPhases-1:0][  EntryDepth:0] count_q;
  phase_mask_t                                 update_q;
  phase_mask_t                                 period_start_q;
  qd_time_t    [NumPhases-1:0]                 boundary_q;
  period_t     [NumPhases-1:0]                 period_q;
  length_t     [NumPhases-1:0]                 length_q;
  phase_mask_t                                 boundary_pending_q;
  plan_entry_t [NumPhases-1:0][EntryDepth-1:0] entry_d;
  logic        [NumPhases-1:0][  EntryDepth:0] count_d;
  phase_mask_t                                 entry_pop;
  phase_mask_t                                 entry_push;
  plan_entry_t                                 entry_new;

  // Sample offsets and lead at the plan clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q      <= '0;
      offset_prev_q <= '0;
      lead_q        <= UpdateLeadMin;
      lead_master_q <= '0;
      half_up_q     <= '0;
    end else begin
      if (plan_i) begin
        offset_q      <= offset_i;
        offset_prev_q <= offset_q;
        lead_q        <= (update_lead_i < UpdateLeadMin) ? UpdateLeadMin : update_lead_i;
      end
      if (plan_ready_i) begin
        lead_master_q <= plan_master_i - qd_time_t'(lead_q);
        half_up_q     <= plan_period_cur_i - (plan_period_cur_i >> 1);
      end
    end
  end

  // Step through the phases, one multiply per clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_active_q     <= 1'b0;
      seq_index_q      <= '0;
      product_valid_q  <= 1'b0;
      product_index_q  <= '0;
      product_q        <= '0;
      length_base_q    <= '0;
      length_changed_q <= 1'b0;
    end else begin
      if (plan_ready_i) begin
        seq_active_q <= 1'b1;
        seq_index_q  <= '0;
      end else if (seq_active_q) begin
        seq_index_q <= seq_index_q + PhaseIdxW'(1);
        if (seq_index_q == PhaseIdxW'(NumPhases - 1)) begin
          seq_active_q <= 1'b0;
        end
      end
      product_valid_q <= seq_active_q;
      product_index_q <= seq_index_q;
      if (seq_active_q) begin
        product_q        <= ProductW'(offset_q[seq_index_q]) * ProductW'(plan_period_i);
        length_base_q    <= length_base;
        length_changed_q <= length_changed;
      end
    end
  end

  // Form the length without the new start while the offset is multiplied
  always_comb begin
    length_base = length_sum_t'({1'b0, plan_period_i}) -
        length_sum_t'({1'b0, start_last_q[seq_index_q]});
    if (!has_cur_q[seq_index_q]) begin
      length_base = length_base + length_sum_t'({1'b0, plan_period_cur_i});
    end
    length_changed = prior_valid_q[seq_index_q] && (!has_cur_q[seq_index_q] ||
        plan_setting_changed_i || (offset_q[seq_index_q] != offset_prev_q[seq_index_q]));
  end

  // Place the start and test for a short period
  assign start      = period_t'(product_q >> OffsetW);
  assign has_cur    = has_cur_q[product_index_q];
  assign start_cur  = start_cur_q[product_index_q];
  assign span       = span_t'(start) - span_t'(start_cur) + span_t'(half_up_q);
  assign skip       = has_cur && (span < 0);

  // Add the new start, a negative length standing for zero
  assign length_sum = length_base_q + length_sum_t'({1'b0, start});

  always_comb begin
    if (!length_changed_q) begin
      length_new = length_t'(plan_period_i);
    end else if (length_sum < 0) begin
      length_new = '0;
    end else begin
      length_new = length_t'(length_sum);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_cur_q   <= '0;
      start_next_q  <= '0;
      has_cur_q     <= '0;
      has_next_q    <= '0;
      start_last_q  <= '0;
      prior_valid_q <= '0;
    end else begin
      if (wrap_i) begin
        start_cur_q <= start_next_q;
        has_cur_q   <= has_next_q;
      end
      if (product_valid_q) begin
        start_next_q[product_index_q] <= start;
        has_next_q[product_index_q]   <= !skip;
        if (!skip) begin
          start_last_q[product_index_q]  <= start;
          prior_valid_q[product_index_q] <= 1'b1;
        end
      end
    end
  end

  // Queue the planned boundaries
  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      entry_pop[k] = (count_q[k] != '0) && (entry_q[k][0].update == now_next_i);
      entry_push[k] = product_valid_q && (product_index_q == PhaseIdxW'(k)) && !skip;
      entry_d[k] = entry_q[k];
      count_d[k] = count_q[k];
      if (entry_pop[k]) begin
        entry_d[k][0] = entry_q[k][1];
        count_d[k]    = count_d[k] - (EntryDepth + 1)'(1);
      end
      if (entry_push[k]) begin
        entry_d[k][count_d[k][0]] = entry_new;
        count_d[k]                = count_d[k] + (EntryDepth + 1)'(1);
      end
    end
  end

  assign entry_new.update   = lead_master_q + qd_time_t'(start);
  assign entry_new.boundary = plan_master_i + qd_time_t'(start);
  assign entry_new.period   = plan_period_i;
  assign entry_new.length   = length_new;
  assign entry_new.changed  = length_changed_q;

  // Fire update and boundary events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q            <= '0;
      count_q            <= '0;
      update_q           <= '0;
      period_start_q     <= '0;
      boundary_q         <= '0;
      period_q           <= '0;
      length_q           <= '0;
      boundary_pending_q <= '0;
    end else begin
      entry_q  <= entry_d;
      count_q  <= count_d;
      update_q <= entry_pop;
      for (int k = 0; k < NumPhases; k++) begin
        period_start_q[k] <= boundary_pending_q[k] && (boundary_q[k] == now_next_i);
        if (entry_pop[k]) begin
          boundary_q[k]         <= entry_q[k][0].boundary;
          period_q[k]           <= entry_q[k][0].period;
          length_q[k]           <= entry_q[k][0].length;
          boundary_pending_q[k] <= 1'b1;
        end else if (boundary_q[k] == now_next_i) begin
          boundary_pending_q[k] <= 1'b0;
        end
      end
    end
  end

  assign update_o       = update_q;
  assign period_start_o = period_start_q;
  assign boundary_o     = boundary_q;
  assign period_o       = period_q;
  assign length_o       = length_q;

  // Length of a changed boundary, worked from the boundary clocks
  function automatic length_t length_expected(qd_time_t boundary, period_t period,
                                              qd_time_t last_boundary, period_t last_period);
    check_sum_t sum;
    sum = check_sum_t'($signed({1'b0, period})) + check_sum_t'($signed(boundary - last_boundary)) -
        check_sum_t'($signed({1'b0, last_period}));
    return (sum < 0) ? '0 : length_t'(sum);
  endfunction

  // Planner checks
  for (genvar k = 0; k < NumPhases; k++) begin : gen_check
    `QD_ASSERT_IMPL(PlanLengthChanged_A, entry_pop[k] && entry_q[k][0].changed,
                    entry_q[k][0].length == length_expected(
                    entry_q[k][0].boundary, entry_q[k][0].period, boundary_q[k], period_q[k]))
    `QD_ASSERT_IMPL(PlanLengthSteady_A, entry_pop[k] && !entry_q[k][0].changed,
                    entry_q[k][0].length == length_t'(entry_q[k][0].period))
    `QD_COVER(PlanLengthChanged_C, entry_push[k] && entry_new.changed)
    `QD_ASSERT(PlanEntryDepth_A, count_q[k] <= (EntryDepth + 1)'(EntryDepth))
    `QD_ASSERT_IMPL(PlanBoundaryOrder_A, entry_pop[k],
                    !boundary_pending_q[k] || (boundary_q[k] == now_next_i))
    `QD_ASSERT_IMPL(PlanEntryFuture_A, entry_push[k], $signed(entry_new.update - now_next_i) > 0)
  end
  `QD_ASSERT(PlanSequenceDone_A, !(seq_active_q && wrap_i))

endmodule
