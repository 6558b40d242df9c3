// Fault manager proof wrapper

`include "qd_assert.svh"

module qd_fault_formal
  import qd_pkg::*;
  import qd_fault_pkg::*;
#(
    parameter int unsigned RetryClearPeriods = 2,
    parameter int unsigned EventBound        = NumSources + 1
) (
    input logic         clk_i,
    input logic         rst_ni,
    input cfg_fault_t   cfg_i,
    input timebase_t    timebase_i,
    input seq_ctrl_t    seq_i,
    input logic         enable_i,
    input logic         clear_i,
    input source_mask_t cond_i
);

  localparam int unsigned QuietW = $clog2(EventBound + 2);
  localparam int unsigned RetryW = 5;
  localparam int unsigned RegulateW = $clog2(RetryClearPeriods + 1);

  source_mask_t                  trip;
  fault_resp_e  [NumSources-1:0] applied;
  logic                          rearm;
  fault_ctrl_t                   ctrl;
  fault_event_t                  event_out;

  // Detector conditions are free, so the proof covers every detector
  qd_fault_log u_log (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .cond_i   (cond_i),
      .applied_i(applied),
      .rearm_i  (rearm),
      .trip_o   (trip),
      .event_o  (event_out)
  );

  qd_fault_resp #(
      .RetryClearPeriods(RetryClearPeriods)
  ) u_resp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cfg_i     (cfg_i),
      .timebase_i(timebase_i),
      .seq_i     (seq_i),
      .enable_i  (enable_i),
      .clear_i   (clear_i),
      .trip_i    (trip),
      .applied_o (applied),
      .rearm_o   (rearm),
      .ctrl_o    (ctrl)
  );

  // Sort the trips of this clock by applied response
  logic         latch_trip;
  logic         hiccup_trip;
  phase_mask_t  off_trip;
  source_mask_t logged_trip;
  source_mask_t event_source;

  always_comb begin
    latch_trip   = 1'b0;
    hiccup_trip  = 1'b0;
    off_trip     = '0;
    logged_trip  = '0;
    event_source = '0;
    for (int s = 0; s < NumSources; s++) begin
      if (trip[s] && applied[s] == RespLatch) latch_trip = 1'b1;
      if (trip[s] && applied[s] == RespHiccup) hiccup_trip = 1'b1;
      if (trip[s] && applied[s] == RespPhaseOff) off_trip[source_phase(s)] = 1'b1;
      logged_trip[s] = trip[s] && applied[s] != RespIgnore;
      event_source[s] = event_out.valid && event_out.code == source_code(s) &&
          event_out.phase == source_phase(s);
    end
  end

  // Past values
  logic                     past_valid_q;
  logic                     past_latch_trip_q;
  logic                     past_hiccup_trip_q;
  phase_mask_t              past_off_trip_q;
  logic                     past_enable_q;
  logic                     past_enable_fall_q;
  logic                     past_clear_q;
  logic                     past_latched_q;
  logic                     past_hiccup_q;
  logic                     past_state_regulate_q;
  logic                     past_master_q;
  logic        [RetryW-1:0] past_limit_q;
  logic                     enable_fall;

  assign enable_fall = past_enable_q && !enable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q          <= 1'b0;
      past_latch_trip_q     <= 1'b0;
      past_hiccup_trip_q    <= 1'b0;
      past_off_trip_q       <= '0;
      past_enable_q         <= 1'b0;
      past_enable_fall_q    <= 1'b0;
      past_clear_q          <= 1'b0;
      past_latched_q        <= 1'b0;
      past_hiccup_q         <= 1'b0;
      past_state_regulate_q <= 1'b0;
      past_master_q         <= 1'b0;
      past_limit_q          <= '0;
    end else begin
      past_valid_q          <= 1'b1;
      past_latch_trip_q     <= latch_trip;
      past_hiccup_trip_q    <= hiccup_trip;
      past_off_trip_q       <= off_trip;
      past_enable_q         <= enable_i;
      past_enable_fall_q    <= enable_fall;
      past_clear_q          <= clear_i;
      past_latched_q        <= ctrl.latched;
      past_hiccup_q         <= ctrl.hiccup;
      past_state_regulate_q <= seq_i.state == SeqRegulate;
      past_master_q         <= timebase_i.master_start;
      past_limit_q          <= RetryW'(cfg_i.retry_limit);
    end
  end

  // Expect an event for every logged trip, merging trips while one waits
  source_mask_t                  waiting_q;
  fault_resp_e  [NumSources-1:0] expected_q;
  logic         [    QuietW-1:0] quiet_q;
  source_mask_t                  event_extra;

  assign event_extra = event_source & ~waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q  <= '0;
      expected_q <= {NumSources{RespIgnore}};
      quiet_q    <= '0;
    end else begin
      for (int s = 0; s < NumSources; s++) begin
        if (logged_trip[s] && (!waiting_q[s] || event_source[s])) begin
          waiting_q[s]  <= 1'b1;
          expected_q[s] <= applied[s];
        end else if (event_source[s]) begin
          waiting_q[s] <= 1'b0;
        end
      end
      if (logged_trip != '0) begin
        quiet_q <= '0;
      end else if (quiet_q != '1) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  logic event_response_ok;

  always_comb begin
    event_response_ok = 1'b1;
    for (int s = 0; s < NumSources; s++) begin
      if (event_source[s] && event_out.response != expected_q[s]) event_response_ok = 1'b0;
    end
  end

  // Count the waits started since the retry count last cleared, one clock behind
  logic [   RetryW-1:0] starts_q;
  logic [RegulateW-1:0] regulate_q;
  logic                 wait_started;
  logic                 retry_full;

  assign wait_started = ctrl.hiccup && !past_hiccup_q;
  assign retry_full   = regulate_q == RegulateW'(RetryClearPeriods);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starts_q   <= '0;
      regulate_q <= '0;
    end else if (past_valid_q) begin
      starts_q <= ((past_clear_q || past_enable_fall_q || retry_full) ? '0 : starts_q) +
          RetryW'(wait_started);
      if (!past_state_regulate_q || wait_started) begin
        regulate_q <= '0;
      end else if (past_master_q && !retry_full) begin
        regulate_q <= regulate_q + 1'b1;
      end
    end
  end

  logic kill_follows;
  logic off_follows;
  logic events_once;
  logic events_bound;
  logic retry_bound;
  logic latch_holds;
  logic latch_or_wait;

  assign kill_follows = !past_valid_q || !(past_latch_trip_q || past_hiccup_trip_q) ||
      ctrl.kill == '1;
  assign off_follows = !past_valid_q || (ctrl.kill & past_off_trip_q) == past_off_trip_q;
  assign events_once = event_extra == '0 && event_response_ok;
  assign events_bound = waiting_q == '0 || quiet_q <= QuietW'(EventBound);
  // A clear in the clock of the trip empties the count before the new wait counts
  assign retry_bound = !wait_started ||
      (((past_clear_q || past_enable_fall_q || retry_full) ? '0 : starts_q) < past_limit_q);
  assign latch_holds = !past_valid_q || !past_latched_q || past_clear_q || past_enable_fall_q ||
      ctrl.latched;
  assign latch_or_wait = !(ctrl.latched && ctrl.hiccup);

`ifdef FORMAL
  // Reset once at the start
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  always_comb begin
    if (rst_ni && !init_q) begin
`ifdef FAULT_KILL
      fault_kill_follows : assert (kill_follows);
      fault_off_follows : assert (off_follows);
`endif
`ifdef FAULT_EVENTS
      fault_events_once : assert (events_once);
`endif
`ifdef FAULT_BOUND
      fault_events_bound : assert (events_bound);
`endif
`ifdef FAULT_RETRY
      fault_retry_bound : assert (retry_bound);
`endif
`ifdef FAULT_LATCH
      fault_latch_holds : assert (latch_holds);
      fault_latch_or_wait : assert (latch_or_wait);
`endif
    end
  end
`else
  `QD_ASSERT(FaultFormalKillFollows_A, kill_follows)
  `QD_ASSERT(FaultFormalOffFollows_A, off_follows)
  `QD_ASSERT(FaultFormalEventsOnce_A, events_once)
  `QD_ASSERT(FaultFormalEventsBound_A, events_bound)
  `QD_ASSERT(FaultFormalRetryBound_A, retry_bound)
  `QD_ASSERT(FaultFormalLatchHolds_A, latch_holds)
  `QD_ASSERT(FaultFormalLatchOrWait_A, latch_or_wait)
`endif

endmodule
