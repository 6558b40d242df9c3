// Trips and log events

`include "qd_assert.svh"

module qd_fault_log
  import qd_pkg::*;
  import qd_fault_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  source_mask_t                  cond_i,
    input  fault_resp_e  [NumSources-1:0] applied_i,
    input  logic                          rearm_i,
    output source_mask_t                  trip_o,
    output fault_event_t                  event_o
);

  source_mask_t                  hold_d;
  source_mask_t                  hold_q;
  source_mask_t                  pending_d;
  source_mask_t                  pending_q;
  source_mask_t                  trip;
  source_mask_t                  queue;
  source_mask_t                  emit;
  logic         [   SourceW-1:0] emit_index;
  fault_resp_e  [NumSources-1:0] response_q;
  fault_event_t                  event_d;
  fault_event_t                  event_q;

  // Trip on a condition that is not held
  assign trip = cond_i & ~hold_q;

  always_comb begin
    for (int s = 0; s < NumSources; s++) begin
      queue[s] = trip[s] && (applied_i[s] != RespIgnore);
    end
  end

  // Hold each tripped source until its condition ends or a re-arm, and its event has left
  assign hold_d = trip | (hold_q & (pending_q | (cond_i & {NumSources{~rearm_i}})));

  // Send the lowest pending source
  always_comb begin
    emit       = '0;
    emit_index = '0;
    for (int s = NumSources - 1; s >= 0; s--) begin
      if (pending_q[s]) begin
        emit_index = SourceW'(s);
      end
    end
    if (pending_q != '0) begin
      emit[emit_index] = 1'b1;
    end
  end

  assign pending_d = (pending_q & ~emit) | queue;

  always_comb begin
    event_d          = '0;
    event_d.valid    = (pending_q != '0);
    event_d.code     = source_code(int'(emit_index));
    event_d.phase    = source_phase(int'(emit_index));
    event_d.response = response_q[emit_index];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q     <= '0;
      pending_q  <= '0;
      event_q    <= '0;
      response_q <= {NumSources{RespIgnore}};
    end else begin
      hold_q    <= hold_d;
      pending_q <= pending_d;
      event_q   <= event_d;
      for (int s = 0; s < NumSources; s++) begin
        if (queue[s]) begin
          response_q[s] <= applied_i[s];
        end
      end
    end
  end

  assign trip_o  = trip;
  assign event_o = event_q;

  `QD_ASSERT(FaultTripNotPending_A, (trip & pending_q) == '0)
  `QD_ASSERT(FaultPendingHeld_A, (pending_q & ~hold_q) == '0)
  `QD_ASSERT(FaultOneEventPerClock_A, $onehot0(emit))
  `QD_ASSERT(FaultPendingLeavesAsEvent_A, (pending_q & ~pending_d) == emit)
  `QD_ASSERT_NEXT(FaultQueuedIsPending_A, queue != '0, (pending_q & $past(queue)) == $past(queue))
  `QD_ASSERT_NEXT(FaultEventFollowsPending_A, pending_q != '0, event_o.valid)
  `QD_ASSERT_NEXT(FaultNoEventWithoutPending_A, pending_q == '0, !event_o.valid)
  `QD_ASSERT_IMPL(FaultEventResponse_A, event_o.valid, event_o.response != RespIgnore)
  `QD_ASSERT_KNOWN(FaultLogKnown_A, {trip_o, event_o})

endmodule
