// DPWM gate sequencer

`include "qd_assert.svh"

module qd_dpwm_gate
  import qd_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  qd_time_t      now_i,
    input  qd_time_t      now_next_i,
    input  logic          kill_i,
    input  logic          cbc_i,
    input  logic          force_on_i,
    input  logic          force_off_i,
    input  logic          force_off_ls_i,
    input  logic          de_i,
    input  logic          zero_cross_i,
    input  logic          running_i,
    input  logic          shed_i,
    input  dead_t         dead_rise_i,
    input  dead_t         dead_fall_i,
    input  min_time_t     on_min_i,
    input  min_time_t     off_min_i,
    input  min_time_t     blank_i,
    input  logic          push_i,
    input  qd_fine_time_t push_rise_i,
    input  qd_fine_time_t push_fall_i,
    input  qd_fine_time_t push_ls_fall_i,
    input  qd_fine_time_t push_ls_rise_i,
    output logic          hs_o,
    output logic          ls_o,
    output fine_t         hs_fine_o,
    output fine_t         ls_fine_o,
    output logic          room_o
);

  localparam int unsigned AgeLimit = 1024;
  localparam int unsigned GapW = FineTimeW + 1;

  typedef logic signed [GapW-1:0] gap_t;

  // Reach a fine time plus a minimum, with old edges always met
  function automatic logic reached(input qd_fine_time_t at, input qd_fine_time_t since,
                                   input min_time_t minimum, input logic recent);
    gap_t gap;
    gap = gap_t'($signed(at - since)) - gap_t'({1'b0, minimum});
    return !recent || (gap >= 0);
  endfunction

  // Tell whether an edge is still young enough to constrain
  function automatic logic young(input qd_time_t now, input qd_time_t at);
    qd_time_t age;
    age = now - at;
    return $signed(age) < $signed(qd_time_t'(AgeLimit));
  endfunction

  // Queues
  dpwm_edge_t    hs_push_first;
  dpwm_edge_t    hs_push_second;
  dpwm_edge_t    ls_push_first;
  dpwm_edge_t    ls_push_second;
  logic          hs_head_valid;
  fine_t         hs_head_fine;
  logic          hs_sched;
  logic          sched_rise;
  logic          ls_head_valid;
  fine_t         ls_head_fine;
  logic          ls_sched;
  logic          ls_sched_rise;
  logic          hs_room;
  logic          ls_room;

  // Gate state
  logic          hs_q;
  logic          ls_q;
  logic          hs_next;
  logic          ls_next;
  logic          ls_request;
  logic          hs_d;
  logic          ls_d;
  fine_t         hs_fine_q;
  fine_t         ls_fine_q;
  fine_t         hs_fine_d;
  fine_t         ls_fine_d;
  qd_fine_time_t hs_at;
  qd_fine_time_t ls_at;

  // Latest edges
  qd_fine_time_t hs_rise_q;
  qd_fine_time_t hs_fall_q;
  qd_fine_time_t ls_fall_q;
  logic          hs_rise_recent_q;
  logic          hs_fall_recent_q;
  logic          ls_fall_recent_q;

  // Guards and holds
  logic          rise_ok;
  logic          on_min_ok;
  logic          blank_ok;
  logic          ls_rise_ok;
  logic          truncate;
  logic          trunc_hold_q;
  logic          trunc_hold;
  logic          force_cut_q;
  logic          force_fresh;
  logic          de_on;
  logic          de_hold_q;

  // Build the pushed edges
  assign hs_push_first  = '{at: push_rise_i, level: 1'b1};
  assign hs_push_second = '{at: push_fall_i, level: 1'b0};
  assign ls_push_first  = '{at: push_ls_fall_i, level: 1'b0};
  assign ls_push_second = '{at: push_ls_rise_i, level: 1'b1};

  qd_dpwm_queue u_hs_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .now_next_i   (now_next_i),
      .push_i       (push_i),
      .push_first_i (hs_push_first),
      .push_second_i(hs_push_second),
      .clear_i      (kill_i),
      .trim_i       (shed_i),
      .head_valid_o (hs_head_valid),
      .head_fine_o  (hs_head_fine),
      .rise_o       (sched_rise),
      .level_next_o (hs_sched),
      .room_o       (hs_room)
  );

  qd_dpwm_queue u_ls_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .now_next_i   (now_next_i),
      .push_i       (push_i),
      .push_first_i (ls_push_first),
      .push_second_i(ls_push_second),
      .clear_i      (kill_i || shed_i),
      .trim_i       (1'b0),
      .head_valid_o (ls_head_valid),
      .head_fine_o  (ls_head_fine),
      .rise_o       (ls_sched_rise),
      .level_next_o (ls_sched),
      .room_o       (ls_room)
  );

  // Form the candidate edge times of the next clock
  assign hs_at = {now_next_i, hs_fine_q};
  assign ls_at = {now_next_i, ls_fine_q};

  // Check the guards
  assign rise_ok = !ls_q && reached(
      hs_at, ls_fall_q, min_time_t'(dead_rise_i), ls_fall_recent_q
  ) && reached(
      hs_at, hs_fall_q, off_min_i, hs_fall_recent_q
  );
  assign on_min_ok = reached(hs_at, hs_rise_q, on_min_i, hs_rise_recent_q);
  assign blank_ok = reached(hs_at, hs_rise_q, blank_i, hs_rise_recent_q);
  assign ls_rise_ok = !hs_q && !hs_next && reached(
      ls_at, hs_fall_q, min_time_t'(dead_fall_i), hs_fall_recent_q
  );

  // Resolve the high-side request
  assign truncate = hs_q && cbc_i && blank_ok;
  assign trunc_hold = trunc_hold_q && !sched_rise;

  // A force-on held across a cut is not fresh, so the limit ends it for good
  assign force_fresh = force_on_i && !force_cut_q;

  always_comb begin
    if (truncate) begin
      hs_next = 1'b0;
    end else if (force_off_i) begin
      hs_next = hs_q && !on_min_ok;
    end else if (force_fresh) begin
      hs_next = hs_q || (rise_ok && !cbc_i);
    end else if (trunc_hold) begin
      hs_next = hs_q && !on_min_ok;
    end else if (running_i && hs_sched) begin
      hs_next = hs_q || rise_ok;
    end else if (!running_i && hs_sched) begin
      hs_next = hs_q;
    end else begin
      hs_next = hs_q && !on_min_ok;
    end
  end

  // Resolve the low-side request
  assign de_on = de_i && (de_hold_q || (zero_cross_i && !hs_q));

  always_comb begin
    if (force_off_ls_i) begin
      ls_request = 1'b1;
    end else if (force_on_i || de_on) begin
      ls_request = 1'b0;
    end else begin
      ls_request = running_i && ls_sched;
    end
    ls_next = ls_request && (ls_q || ls_rise_ok);
  end

  // Apply the kill last, straight into the output register
  assign hs_d = hs_next && !kill_i;
  assign ls_d = ls_next && !kill_i;

  // Hold each fine code across its transition
  always_comb begin
    hs_fine_d = hs_fine_q;
    ls_fine_d = ls_fine_q;
    if (!kill_i && (hs_d == hs_q) && hs_head_valid) begin
      hs_fine_d = hs_head_fine;
    end
    if (!kill_i && (ls_d == ls_q) && ls_head_valid) begin
      ls_fine_d = ls_head_fine;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hs_q      <= 1'b0;
      ls_q      <= 1'b0;
      hs_fine_q <= '0;
      ls_fine_q <= '0;
    end else begin
      hs_q      <= hs_d;
      ls_q      <= ls_d;
      hs_fine_q <= hs_fine_d;
      ls_fine_q <= ls_fine_d;
    end
  end

  // Record the edges that the guards measure from
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hs_rise_q        <= '0;
      hs_fall_q        <= '0;
      ls_fall_q        <= '0;
      hs_rise_recent_q <= 1'b0;
      hs_fall_recent_q <= 1'b0;
      ls_fall_recent_q <= 1'b0;
    end else begin
      hs_rise_recent_q <= hs_rise_recent_q && young(now_i, hs_rise_q[FineTimeW-1:FineW]);
      hs_fall_recent_q <= hs_fall_recent_q && young(now_i, hs_fall_q[FineTimeW-1:FineW]);
      ls_fall_recent_q <= ls_fall_recent_q && young(now_i, ls_fall_q[FineTimeW-1:FineW]);
      if (hs_d && !hs_q) begin
        hs_rise_q        <= hs_at;
        hs_rise_recent_q <= 1'b1;
      end
      if (!hs_d && hs_q) begin
        hs_fall_q        <= hs_at;
        hs_fall_recent_q <= 1'b1;
      end
      if (!ls_d && ls_q) begin
        ls_fall_q        <= ls_at;
        ls_fall_recent_q <= 1'b1;
      end
    end
  end

  // Keep the truncation and diode-emulation holds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trunc_hold_q <= 1'b0;
      force_cut_q  <= 1'b0;
      de_hold_q    <= 1'b0;
    end else begin
      trunc_hold_q <= !kill_i && (truncate || trunc_hold);
      force_cut_q  <= !kill_i && force_on_i && (truncate || force_cut_q);
      de_hold_q    <= !kill_i && de_on && !(hs_d && !hs_q);
    end
  end

  assign room_o    = hs_room && ls_room;
  assign hs_o      = hs_q;
  assign ls_o      = ls_q;
  assign hs_fine_o = hs_fine_q;
  assign ls_fine_o = ls_fine_q;

`ifndef QD_NO_ASSERT
  // Observe the outputs at fine resolution
  logic          obs_hs_prev_q;
  logic          obs_ls_prev_q;
  logic          obs_kill_q;
  fine_t         obs_hs_fine_prev_q;
  fine_t         obs_ls_fine_prev_q;
  qd_fine_time_t obs_hs_rise_q;
  qd_fine_time_t obs_hs_fall_q;
  qd_fine_time_t obs_ls_fall_q;
  logic          obs_hs_rise_seen_q;
  logic          obs_hs_fall_seen_q;
  logic          obs_ls_fall_seen_q;
  logic          obs_rise_cause_q;
  logic          obs_rise_sched_q;
  logic          obs_cbc_q;
  dead_t         obs_dead_rise_q;
  dead_t         obs_dead_fall_q;
  min_time_t     obs_on_min_q;
  min_time_t     obs_off_min_q;
  qd_fine_time_t obs_hs_edge;
  qd_fine_time_t obs_ls_edge;
  logic          obs_hs_rise;
  logic          obs_hs_fall;
  logic          obs_ls_rise;
  logic          obs_ls_fall;

  assign obs_hs_edge = {now_i, hs_fine_q};
  assign obs_ls_edge = {now_i, ls_fine_q};
  assign obs_hs_rise = hs_q && !obs_hs_prev_q;
  assign obs_hs_fall = !hs_q && obs_hs_prev_q;
  assign obs_ls_rise = ls_q && !obs_ls_prev_q;
  assign obs_ls_fall = !ls_q && obs_ls_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_hs_prev_q      <= 1'b0;
      obs_ls_prev_q      <= 1'b0;
      obs_kill_q         <= 1'b0;
      obs_hs_fine_prev_q <= '0;
      obs_ls_fine_prev_q <= '0;
      obs_hs_rise_q      <= '0;
      obs_hs_fall_q      <= '0;
      obs_ls_fall_q      <= '0;
      obs_hs_rise_seen_q <= 1'b0;
      obs_hs_fall_seen_q <= 1'b0;
      obs_ls_fall_seen_q <= 1'b0;
      obs_rise_cause_q   <= 1'b0;
      obs_rise_sched_q   <= 1'b0;
      obs_cbc_q          <= 1'b0;
      obs_dead_rise_q    <= '0;
      obs_dead_fall_q    <= '0;
      obs_on_min_q       <= '0;
      obs_off_min_q      <= '0;
    end else begin
      obs_hs_prev_q      <= hs_q;
      obs_ls_prev_q      <= ls_q;
      obs_kill_q         <= kill_i;
      obs_hs_fine_prev_q <= hs_fine_q;
      obs_ls_fine_prev_q <= ls_fine_q;
      obs_rise_cause_q   <= hs_sched || force_on_i;
      obs_rise_sched_q   <= hs_sched && running_i;
      obs_cbc_q          <= cbc_i;
      obs_dead_rise_q    <= dead_rise_i;
      obs_dead_fall_q    <= dead_fall_i;
      obs_on_min_q       <= on_min_i;
      obs_off_min_q      <= off_min_i;
      obs_hs_rise_seen_q <= obs_hs_rise_seen_q && young(now_i, obs_hs_rise_q[FineTimeW-1:FineW]);
      obs_hs_fall_seen_q <= obs_hs_fall_seen_q && young(now_i, obs_hs_fall_q[FineTimeW-1:FineW]);
      obs_ls_fall_seen_q <= obs_ls_fall_seen_q && young(now_i, obs_ls_fall_q[FineTimeW-1:FineW]);
      if (obs_hs_rise) begin
        obs_hs_rise_q      <= obs_hs_edge;
        obs_hs_rise_seen_q <= 1'b1;
      end
      if (obs_hs_fall) begin
        obs_hs_fall_q      <= obs_hs_edge;
        obs_hs_fall_seen_q <= 1'b1;
      end
      if (obs_ls_fall) begin
        obs_ls_fall_q      <= obs_ls_edge;
        obs_ls_fall_seen_q <= 1'b1;
      end
    end
  end

  // Gate invariants
  `QD_ASSERT(GateNoOverlap_A, !(hs_q && ls_q))
  `QD_ASSERT_IMPL(GateDeadRise_A, obs_hs_rise, reached(
                  obs_hs_edge, obs_ls_fall_q, min_time_t'(obs_dead_rise_q), obs_ls_fall_seen_q))
  `QD_ASSERT_IMPL(GateDeadFall_A, obs_ls_rise, reached(
                  obs_ls_edge, obs_hs_fall_q, min_time_t'(obs_dead_fall_q), obs_hs_fall_seen_q))
  `QD_ASSERT_IMPL(GateMinOn_A, obs_hs_fall && !obs_kill_q, reached(
                  obs_hs_edge, obs_hs_rise_q, obs_on_min_q, obs_hs_rise_seen_q))
  `QD_ASSERT_IMPL(GateMinOff_A, obs_hs_rise, reached(obs_hs_edge, obs_hs_fall_q, obs_off_min_q,
                                                     obs_hs_fall_seen_q))
  `QD_ASSERT_IMPL(GateRiseCause_A, obs_hs_rise, obs_rise_cause_q)
  `QD_ASSERT_IMPL(GateHsFineHeld_A, hs_q != obs_hs_prev_q, hs_fine_q == obs_hs_fine_prev_q)
  `QD_ASSERT_IMPL(GateLsFineHeld_A, ls_q != obs_ls_prev_q, ls_fine_q == obs_ls_fine_prev_q)
  `QD_ASSERT_NEXT(GateKillOff_A, kill_i, !hs_q && !ls_q)
  `QD_ASSERT_IMPL(GateForcedRiseNoLimit_A, obs_hs_rise && !obs_rise_sched_q, !obs_cbc_q)
  `QD_ASSERT_IMPL(
      GateMinimumsSane_A, 1'b1,
      (on_min_i >= min_time_t'(32)) && (off_min_i >= min_time_t'(32)) && (dead_rise_i >= DeadTimeMin) && (dead_fall_i >= DeadTimeMin))
  `QD_COVER(GateTruncate_C, truncate)
  `QD_COVER(GateDiodeEmulation_C, de_on && ls_q)
  `QD_COVER(GateLsScheduledRise_C, ls_sched_rise && running_i)
`endif

endmodule
