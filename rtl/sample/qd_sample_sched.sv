// Current conversion scheduler

`include "qd_assert.svh"

module qd_sample_sched
  import qd_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  qd_time_t                        now_i,
    input  phase_timing_t [  NumPhases-1:0] timing_i,
    input  logic          [2*NumPhases-1:0] prev_valid_i,
    input  qd_fine_time_t [2*NumPhases-1:0] prev_time_i,
    input  logic          [2*NumPhases-1:0] recent_valid_i,
    input  qd_fine_time_t [2*NumPhases-1:0] recent_time_i,
    input  phase_mask_t                     active_i,
    input  logic          [            7:0] iph_lead_i,
    input  logic          [            7:0] own_after_i,
    input  dead_t                           dead_fall_i,
    output logic                            req_o,
    output phase_mask_t                     req_mask_o,
    output phase_mask_t                     valley_o,
    output phase_mask_t                     peak_o,
    output logic                            after_o
);

  // The bus is read this many clocks before an instant.
  localparam int unsigned Lookahead = 20;
  localparam int unsigned Span = IphReqSpacing - 1;
  localparam int unsigned RelW = 10;
  localparam logic [RelW-1:0] RelMax = '1;
  localparam int unsigned ExtraW = 5;
  localparam int unsigned SinceW = 5;
  localparam int unsigned NumCands = 3;
  localparam dead_t DeadMin = 8'd16;
  localparam logic [SinceW-1:0] SinceMax = '1;

  typedef struct packed {
    logic        valid;
    logic        after;
    phase_mask_t valley;
    phase_mask_t peak;
  } plan_t;

  qd_time_t                                                target;
  dead_t                                                   dead_fall;
  logic          [NumPhases-1:0][NumCands-1:0]             rise_valid;
  qd_fine_time_t [NumPhases-1:0][NumCands-1:0]             rise_time;
  logic          [NumPhases-1:0][NumCands-1:0]             fall_valid;
  qd_fine_time_t [NumPhases-1:0][NumCands-1:0]             fall_time;
  logic          [NumPhases-1:0][NumCands-1:0][ExtraW-1:0] fall_extra;
  phase_mask_t                                             rise_hit;
  phase_mask_t                                             fall_hit;
  logic          [NumPhases-1:0][  ExtraW-1:0]             extra;

  phase_mask_t                                             rise_hit_q;
  phase_mask_t                                             fall_hit_q;
  logic          [NumPhases-1:0][  ExtraW-1:0]             extra_q;
  logic          [          7:0]                           lead_q;
  logic          [          7:0]                           after_q;

  logic                                                    exists_q;
  logic          [     RelW-1:0]                           count_q;
  phase_mask_t                                             valley_q;
  phase_mask_t                                             peak_q;
  logic                                                    multi_q;
  logic          [     RelW-1:0]                           end_rel_q;
  logic                                                    after_pending_q;
  logic          [     RelW-1:0]                           after_rel_q;

  logic                                                    any_hit;
  logic          [          3:0]                           hit_count;
  logic                                                    many_hits;
  logic          [   ExtraW-1:0]                           extra_max;
  logic          [     RelW-1:0]                           end_off;
  logic          [     RelW-1:0]                           rel;
  logic                                                    joinable;
  logic                                                    opening;
  phase_mask_t                                             valley_all;
  phase_mask_t                                             peak_all;
  logic          [     RelW-1:0]                           end_rel_all;
  logic                                                    multi_all;
  logic                                                    emit_before;
  logic                                                    emit_after;
  plan_t                                                   plan_d;

  plan_t                                                   plan_q;
  plan_t                                                   plan_2q;
  plan_t                                                   plan_3q;
  logic                                                    req_q;
  phase_mask_t                                             req_mask_q;
  phase_mask_t                                             valley_out_q;
  phase_mask_t                                             peak_out_q;
  logic                                                    after_out_q;
  logic          [   SinceW-1:0]                           since_q;

  // Find instants that fall on the planned clock
  assign target    = now_i + qd_time_t'(Lookahead) + qd_time_t'(iph_lead_i);
  assign dead_fall = (dead_fall_i < DeadMin) ? DeadMin : dead_fall_i;

  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      rise_valid[k] = {recent_valid_i[2*k], prev_valid_i[2*k], timing_i[k].next_rise_valid};
      rise_time[k]  = {recent_time_i[2*k], prev_time_i[2*k], timing_i[k].next_rise};
      fall_valid[k] = {recent_valid_i[2*k+1], prev_valid_i[2*k+1], timing_i[k].next_fall_valid};
      fall_time[k]  = {recent_time_i[2*k+1], prev_time_i[2*k+1], timing_i[k].next_fall};
    end
  end

  // Duplicate hits on one edge merge into its phase bit.
  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      rise_hit[k] = 1'b0;
      fall_hit[k] = 1'b0;
      extra[k]    = '0;
      for (int c = 0; c < NumCands; c++) begin
        if (active_i[k] && rise_valid[k][c] && (rise_time[k][c][FineTimeW-1:FineW] == target)) begin
          rise_hit[k] = 1'b1;
        end
        if (active_i[k] && fall_valid[k][c] && (fall_time[k][c][FineTimeW-1:FineW] == target)) begin
          fall_hit[k] = 1'b1;
          if (fall_extra[k][c] > extra[k]) begin
            extra[k] = fall_extra[k][c];
          end
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      for (int c = 0; c < NumCands; c++) begin
        fall_extra[k][c] = ExtraW'(({5'b00000, fall_time[k][c][FineW-1:0]} + {1'b0, dead_fall}) >>
            FineW);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rise_hit_q <= '0;
      fall_hit_q <= '0;
      extra_q    <= '0;
      lead_q     <= '0;
      after_q    <= '0;
    end else begin
      rise_hit_q <= rise_hit;
      fall_hit_q <= fall_hit;
      extra_q    <= extra;
      lead_q     <= iph_lead_i;
      after_q    <= own_after_i;
    end
  end

  // Group the instants into clusters
  always_comb begin
    any_hit   = |{rise_hit_q, fall_hit_q};
    extra_max = '0;
    for (int k = 0; k < NumPhases; k++) begin
      if (fall_hit_q[k] && (extra_q[k] > extra_max)) begin
        extra_max = extra_q[k];
      end
    end
    hit_count = '0;
    for (int k = 0; k < NumPhases; k++) begin
      hit_count = hit_count + 4'(rise_hit_q[k]) + 4'(fall_hit_q[k]);
    end
    many_hits   = hit_count >= 4'd2;
    end_off     = RelW'(lead_q) + RelW'(after_q) + RelW'(extra_max) + RelW'(1);
    rel         = (count_q == RelMax) ? RelMax : count_q + RelW'(1);
    joinable    = exists_q && (rel <= RelW'(Span));
    opening     = any_hit && !joinable;

    valley_all  = valley_q | rise_hit_q;
    peak_all    = peak_q | fall_hit_q;
    multi_all   = multi_q || (any_hit && joinable);
    end_rel_all = end_rel_q;
    if (any_hit && joinable && ((rel + end_off) > end_rel_q)) begin
      end_rel_all = rel + end_off;
    end

    emit_before = joinable && (rel == RelW'(Span));
    emit_after = after_pending_q && !opening && (rel == after_rel_q + RelW'(Span));

    plan_d = '0;
    if (emit_before) begin
      plan_d = '{valid: 1'b1, after: 1'b0, valley: valley_all, peak: peak_all};
    end else if (emit_after) begin
      plan_d = '{valid: 1'b1, after: 1'b1, valley: '0, peak: '0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exists_q        <= 1'b0;
      count_q         <= '0;
      valley_q        <= '0;
      peak_q          <= '0;
      multi_q         <= 1'b0;
      end_rel_q       <= '0;
      after_pending_q <= 1'b0;
      after_rel_q     <= '0;
    end else begin
      if (opening) begin
        exists_q        <= 1'b1;
        count_q         <= '0;
        valley_q        <= rise_hit_q;
        peak_q          <= fall_hit_q;
        multi_q         <= many_hits;
        end_rel_q       <= end_off;
        after_pending_q <= 1'b0;
      end else begin
        count_q <= rel;
        if (joinable) begin
          valley_q  <= valley_all;
          peak_q    <= peak_all;
          multi_q   <= multi_all;
          end_rel_q <= end_rel_all;
        end
        if (emit_before) begin
          after_pending_q <= multi_all;
          after_rel_q <= (end_rel_all < RelW'(IphReqSpacing)) ? RelW'(IphReqSpacing) : end_rel_all;
        end else if (emit_after) begin
          after_pending_q <= 1'b0;
        end
      end
    end
  end

  // Delay plans to their request clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_q       <= '0;
      plan_2q      <= '0;
      plan_3q      <= '0;
      req_q        <= 1'b0;
      req_mask_q   <= '0;
      valley_out_q <= '0;
      peak_out_q   <= '0;
      after_out_q  <= 1'b0;
      since_q      <= SinceMax;
    end else begin
      plan_q       <= plan_d;
      plan_2q      <= plan_q;
      plan_3q      <= plan_2q;
      req_q        <= plan_3q.valid && (active_i != '0);
      req_mask_q   <= plan_3q.valid ? active_i : '0;
      valley_out_q <= plan_3q.valley;
      peak_out_q   <= plan_3q.peak;
      after_out_q  <= plan_3q.after;
      if (req_q) begin
        since_q <= SinceW'(1);
      end else if (since_q != SinceMax) begin
        since_q <= since_q + SinceW'(1);
      end
    end
  end

  assign req_o      = req_q;
  assign req_mask_o = req_mask_q;
  assign valley_o   = valley_out_q;
  assign peak_o     = peak_out_q;
  assign after_o    = after_out_q;

  `QD_ASSERT(IphSpacing_A, req_q |-> (since_q >= SinceW'(IphReqSpacing)))
  `QD_ASSERT(PlanSingle_A, !(emit_before && emit_after))
  `QD_ASSERT_KNOWN(ReqKnown_A, req_o)

endmodule
