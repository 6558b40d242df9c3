// DPWM phase boundary planner

`include "qd_assert.svh"

module qd_dpwm_planner
  import qd_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic        [          7:0] update_lead_i,
    input  offset_t     [NumPhases-1:0] offset_i,
    input  qd_time_t                    now_next_i,
    input  logic                        wrap_i,
    input  logic                        plan_i,
    input  logic                        plan_ready_i,
    input  period_t                     plan_period_i,
    input  period_t                     plan_period_cur_i,
    input  qd_time_t                    plan_master_i,
    output phase_mask_t                 update_o,
    output phase_mask_t                 period_start_o,
    output qd_time_t    [NumPhases-1:0] boundary_o,
    output period_t     [NumPhases-1:0] period_o
);

  localparam int unsigned EntryDepth = 2;
  localparam int unsigned ProductW = OffsetW + PeriodW;
  localparam int unsigned SpanW = PeriodW + 2;
  localparam logic [7:0] UpdateLeadMin = 8'd32;

  typedef logic signed [SpanW-1:0] span_t;

  typedef struct packed {
    qd_time_t update;
    qd_time_t boundary;
    period_t  period;
  } plan_entry_t;

  // Sampled plan inputs
  offset_t     [NumPhases-1:0]                 offset_q;
  logic        [          7:0]                 lead_q;
  qd_time_t                                    lead_master_q;
  period_t                                     half_up_q;

  // Multiply sequence
  logic                                        seq_active_q;
  logic        [PhaseIdxW-1:0]                 seq_index_q;
  logic                                        product_valid_q;
  logic        [PhaseIdxW-1:0]                 product_index_q;
  logic        [ ProductW-1:0]                 product_q;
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

  // Per-phase entries and events
  plan_entry_t [NumPhases-1:0][EntryDepth-1:0] entry_q;
  logic        [NumPhases-1:0][  EntryDepth:0] count_q;
  phase_mask_t                                 update_q;
  phase_mask_t                                 period_start_q;
  qd_time_t    [NumPhases-1:0]                 boundary_q;
  period_t     [NumPhases-1:0]                 period_q;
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
      lead_q        <= UpdateLeadMin;
      lead_master_q <= '0;
      half_up_q     <= '0;
    end else begin
      if (plan_i) begin
        offset_q <= offset_i;
        lead_q   <= (update_lead_i < UpdateLeadMin) ? UpdateLeadMin : update_lead_i;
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
      seq_active_q    <= 1'b0;
      seq_index_q     <= '0;
      product_valid_q <= 1'b0;
      product_index_q <= '0;
      product_q       <= '0;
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
        product_q <= ProductW'(offset_q[seq_index_q]) * ProductW'(plan_period_i);
      end
    end
  end

  // Place the start and test for a short period
  assign start     = period_t'(product_q >> OffsetW);
  assign has_cur   = has_cur_q[product_index_q];
  assign start_cur = start_cur_q[product_index_q];
  assign span      = span_t'(start) - span_t'(start_cur) + span_t'(half_up_q);
  assign skip      = has_cur && (span < 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_cur_q  <= '0;
      start_next_q <= '0;
      has_cur_q    <= '0;
      has_next_q   <= '0;
    end else begin
      if (wrap_i) begin
        start_cur_q <= start_next_q;
        has_cur_q   <= has_next_q;
      end
      if (product_valid_q) begin
        start_next_q[product_index_q] <= start;
        has_next_q[product_index_q]   <= !skip;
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

  // Fire update and boundary events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q            <= '0;
      count_q            <= '0;
      update_q           <= '0;
      period_start_q     <= '0;
      boundary_q         <= '0;
      period_q           <= '0;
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

  // Planner checks
  for (genvar k = 0; k < NumPhases; k++) begin : gen_check
    `QD_ASSERT(PlanEntryDepth_A, count_q[k] <= (EntryDepth + 1)'(EntryDepth))
    `QD_ASSERT_IMPL(PlanBoundaryOrder_A, entry_pop[k],
                    !boundary_pending_q[k] || (boundary_q[k] == now_next_i))
    `QD_ASSERT_IMPL(PlanEntryFuture_A, entry_push[k], $signed(entry_new.update - now_next_i) > 0)
  end
  `QD_ASSERT(PlanSequenceDone_A, !(seq_active_q && wrap_i))

endmodule
