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
    output logic                            after_o,
    output qd_fine_time_t                   at_o,
    output qd_fine_time_t                   edge_o
);

  // The bus is read this many clocks before an instant.
  localparam int unsigned Lookahead = 20;
  localparam int unsigned Span = IphReqSpacing - 1;
  localparam int unsigned RelW = 10;
  localparam logic [RelW-1:0] RelMax = '1;
  localparam int unsigned ExtraW = 5;
  localparam int unsigned SinceW = 5;
  localparam int unsigned NumCands = 3;
  localparam int unsigned NumPairs = (NumPhases + 1) / 2;
  localparam logic [SinceW-1:0] SinceMax = '1;

  typedef struct packed {
    logic          valid;
    logic          after;
    phase_mask_t   valley;
    phase_mask_t   peak;
    qd_fine_time_t edge_time;
  } plan_t;

  qd_time_t                                                due_offset;
  dead_t                                                   dead_fall;
  logic          [NumPhases-1:0][NumCands-1:0]             rise_valid;
  qd_fine_time_t [NumPhases-1:0][NumCands-1:0]             rise_time;
  logic          [NumPhases-1:0][NumCands-1:0]             fall_valid;
  qd_fine_time_t [NumPhases-1:0][NumCands-1:0]             fall_time;
  logic          [NumPhases-1:0][NumCands-1:0][ExtraW-1:0] fall_extra;
  logic          [NumPhases-1:0][NumCands-1:0]             rise_due;
  logic          [NumPhases-1:0][NumCands-1:0]             fall_due;
  logic          [NumPhases-1:0][NumCands-1:0][ExtraW-1:0] fall_due_extra;
  phase_mask_t                                             rise_hit;
  phase_mask_t                                             fall_hit;
  logic          [NumPhases-1:0][  ExtraW-1:0]             extra;

  phase_mask_t                                             rise_hit_q;
  phase_mask_t                                             fall_hit_q;
  logic          [NumPhases-1:0][  ExtraW-1:0]             extra_q;
  logic          [     RelW-1:0]                           end_base_q;
  logic          [FineSteps-1:0]                           fine_seen;
  logic          [FineSteps-1:0]                           fine_seen_q;
  qd_time_t                                                edge_clock_q;
  fine_t                                                   fine_low;
  fine_t                                                   fine_high;
  qd_fine_time_t                                           edge_low_q;
  qd_fine_time_t                                           edge_high_q;
  qd_fine_time_t                                           first_edge_q;
  qd_fine_time_t                                           last_edge_q;
  qd_fine_time_t                                           last_edge_all;
  qd_fine_time_t                                           after_edge_q;

  logic                                                    any_hit;
  logic          [ NumPairs-1:0][  ExtraW-1:0]             extra_pair;
  logic          [   ExtraW-1:0]                           extra_max;
  phase_mask_t                                             rise_hit_2q;
  phase_mask_t                                             fall_hit_2q;
  logic                                                    any_hit_q;
  logic          [     RelW-1:0]                           end_off_q;

  logic                                                    exists_q;
  logic          [     RelW-1:0]                           rel_q;
  phase_mask_t                                             valley_q;
  phase_mask_t                                             peak_q;
  logic          [     RelW-1:0]                           end_rel_q;
  logic                                                    after_pending_q;
  logic          [     RelW-1:0]                           after_rel_q;

  logic          [     RelW-1:0]                           rel_next;
  logic          [     RelW-1:0]                           after_start;
  logic          [     RelW-1:0]                           end_joined;
  logic                                                    joinable;
  logic                                                    opening;
  phase_mask_t                                             valley_all;
  phase_mask_t                                             peak_all;
  logic          [     RelW-1:0]                           end_rel_all;
  logic                                                    emit_before;
  logic                                                    emit_after;
  plan_t                                                   plan_d;

  plan_t                                                   plan_q;
  plan_t                                                   plan_2q;
  logic                                                    req_q;
  phase_mask_t                                             req_mask_q;
  phase_mask_t                                             valley_out_q;
  phase_mask_t                                             peak_out_q;
  logic                                                    after_out_q;
  logic          [   SinceW-1:0]                           since_q;
  qd_fine_time_t                                           edge_out_q;

  // Find instants that fall on the planned clock
  assign due_offset = qd_time_t'(Lookahead) + qd_time_t'(iph_lead_i);
  assign dead_fall  = dead_time_effective(dead_fall_i);

  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      rise_valid[k] = {recent_valid_i[2*k], prev_valid_i[2*k], timing_i[k].next_rise_valid};
      rise_time[k]  = {recent_time_i[2*k], prev_time_i[2*k], timing_i[k].next_rise};
      fall_valid[k] = {recent_valid_i[2*k+1], prev_valid_i[2*k+1], timing_i[k].next_fall_valid};
      fall_time[k]  = {recent_time_i[2*k+1], prev_time_i[2*k+1], timing_i[k].next_fall};
    end
  end

  // An edge is due when its clock equals now + due_offset. Each candidate is
  // compared with the sum directly, which needs no carry chain: a + b == c
  // exactly when a ^ b ^ c equals the carries (a & b) | ((a | b) & ~c)
  // moved up one bit.
  function automatic logic due_at(qd_time_t edge_clock, qd_time_t now, qd_time_t ahead);
    logic [TimeW-2:0] carry;
    carry = (now[TimeW-2:0] & ahead[TimeW-2:0]) |
        ((now[TimeW-2:0] | ahead[TimeW-2:0]) & ~edge_clock[TimeW-2:0]);
    return (now ^ ahead ^ edge_clock) == {carry, 1'b0};
  endfunction

  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      for (int c = 0; c < NumCands; c++) begin
        rise_due[k][c] = active_i[k] && rise_valid[k][c] &&
            due_at(rise_time[k][c][FineTimeW-1:FineW], now_i, due_offset);
        fall_due[k][c] = active_i[k] && fall_valid[k][c] &&
            due_at(fall_time[k][c][FineTimeW-1:FineW], now_i, due_offset);
        fall_due_extra[k][c] = fall_due[k][c] ? fall_extra[k][c] : '0;
      end
    end
  end

  // Note the fine parts of the due edges
  always_comb begin
    fine_seen = '0;
    for (int k = 0; k < NumPhases; k++) begin
      for (int c = 0; c < NumCands; c++) begin
        if (rise_due[k][c]) begin
          fine_seen[rise_time[k][c][FineW-1:0]] = 1'b1;
        end
        if (fall_due[k][c]) begin
          fine_seen[fall_time[k][c][FineW-1:0]] = 1'b1;
        end
      end
    end
  end

  // Duplicate hits on one edge merge into its phase bit.
  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      rise_hit[k] = |rise_due[k];
      fall_hit[k] = |fall_due[k];
      extra[k]    = fall_due_extra[k][0];
      for (int c = 1; c < NumCands; c++) begin
        if (fall_due_extra[k][c] > extra[k]) begin
          extra[k] = fall_due_extra[k][c];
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
      rise_hit_q   <= '0;
      fall_hit_q   <= '0;
      extra_q      <= '0;
      end_base_q   <= '0;
      fine_seen_q  <= '0;
      edge_clock_q <= '0;
    end else begin
      rise_hit_q   <= rise_hit;
      fall_hit_q   <= fall_hit;
      extra_q      <= extra;
      end_base_q   <= RelW'(iph_lead_i) + RelW'(own_after_i) + RelW'(1);
      fine_seen_q  <= fine_seen;
      edge_clock_q <= now_i + due_offset;
    end
  end

  // Summarize the hits of one clock, the largest extension as a tree
  always_comb begin
    any_hit = |{rise_hit_q, fall_hit_q};
    for (int p = 0; p < NumPairs; p++) begin
      extra_pair[p] = extra_q[2*p];
      if ((2 * p + 1 < NumPhases) && (extra_q[2*p+1] > extra_pair[p])) begin
        extra_pair[p] = extra_q[2*p+1];
      end
    end
    extra_max = extra_pair[0];
    for (int p = 1; p < NumPairs; p++) begin
      if (extra_pair[p] > extra_max) begin
        extra_max = extra_pair[p];
      end
    end
  end

  // Pick the earliest and latest fine parts
  always_comb begin
    fine_low  = '0;
    fine_high = '0;
    for (int f = FineSteps - 1; f >= 0; f--) begin
      if (fine_seen_q[f]) begin
        fine_low = fine_t'(f);
      end
    end
    for (int f = 0; f < FineSteps; f++) begin
      if (fine_seen_q[f]) begin
        fine_high = fine_t'(f);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rise_hit_2q <= '0;
      fall_hit_2q <= '0;
      any_hit_q   <= 1'b0;
      end_off_q   <= '0;
      edge_low_q  <= '0;
      edge_high_q <= '0;
    end else begin
      rise_hit_2q <= rise_hit_q;
      fall_hit_2q <= fall_hit_q;
      any_hit_q   <= any_hit;
      end_off_q   <= end_base_q + RelW'(extra_max);
      edge_low_q  <= {edge_clock_q, fine_low};
      edge_high_q <= {edge_clock_q, fine_high};
    end
  end

  // Group the instants into clusters. The register rel_q counts the clocks
  // since the cluster opened, from 1 in the clock after, and stops at RelMax.
  always_comb begin
    joinable    = exists_q && (rel_q <= RelW'(Span));
    opening     = any_hit_q && !joinable;
    rel_next    = opening ? RelW'(1) : (rel_q == RelMax) ? RelMax : rel_q + RelW'(1);

    valley_all  = valley_q | rise_hit_2q;
    peak_all    = peak_q | fall_hit_2q;
    end_joined  = rel_q + end_off_q;
    end_rel_all = end_rel_q;
    if (any_hit_q && joinable && (end_joined > end_rel_q)) begin
      end_rel_all = end_joined;
    end
    last_edge_all = (any_hit_q && joinable) ? edge_high_q : last_edge_q;

    after_start = rel_q - RelW'(Span);
    emit_before = joinable && (rel_q == RelW'(Span));
    emit_after = after_pending_q && !opening && (after_start == after_rel_q);

    plan_d = '0;
    if (emit_before) begin
      plan_d = '{
          valid: 1'b1,
          after: 1'b0,
          valley: valley_all,
          peak: peak_all,
          edge_time: first_edge_q
      };
    end else if (emit_after) begin
      plan_d = '{valid: 1'b1, after: 1'b1, valley: '0, peak: '0, edge_time: after_edge_q};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exists_q        <= 1'b0;
      rel_q           <= RelW'(1);
      valley_q        <= '0;
      peak_q          <= '0;
      end_rel_q       <= '0;
      after_pending_q <= 1'b0;
      after_rel_q     <= '0;
      first_edge_q    <= '0;
      last_edge_q     <= '0;
      after_edge_q    <= '0;
    end else begin
      rel_q <= rel_next;
      if (opening) begin
        exists_q        <= 1'b1;
        valley_q        <= rise_hit_2q;
        peak_q          <= fall_hit_2q;
        end_rel_q       <= end_off_q;
        after_pending_q <= 1'b0;
        first_edge_q    <= edge_low_q;
        last_edge_q     <= edge_high_q;
      end else begin
        if (joinable) begin
          valley_q    <= valley_all;
          peak_q      <= peak_all;
          end_rel_q   <= end_rel_all;
          last_edge_q <= last_edge_all;
        end
        if (emit_before) begin
          after_pending_q <= 1'b1;
          after_edge_q <= last_edge_all;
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
      req_q        <= 1'b0;
      req_mask_q   <= '0;
      valley_out_q <= '0;
      peak_out_q   <= '0;
      after_out_q  <= 1'b0;
      edge_out_q   <= '0;
      since_q      <= SinceMax;
    end else begin
      plan_q       <= plan_d;
      plan_2q      <= plan_q;
      req_q        <= plan_2q.valid && (active_i != '0);
      req_mask_q   <= plan_2q.valid ? active_i : '0;
      valley_out_q <= plan_2q.valley;
      peak_out_q   <= plan_2q.peak;
      after_out_q  <= plan_2q.after;
      edge_out_q   <= plan_2q.edge_time;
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
  assign at_o       = {now_i, fine_t'(0)};
  assign edge_o     = edge_out_q;

  `QD_ASSERT(IphSpacing_A, req_q |-> (since_q >= SinceW'(IphReqSpacing)))
  `QD_ASSERT(PlanSingle_A, !(emit_before && emit_after))
  `QD_ASSERT_KNOWN(ReqKnown_A, req_o)

endmodule
