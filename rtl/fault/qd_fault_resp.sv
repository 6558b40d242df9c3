// Fault responses

`include "qd_assert.svh"

module qd_fault_resp
  import qd_pkg::*;
  import qd_fault_pkg::*;
#(
    parameter int unsigned RetryClearPeriods = 1024
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  cfg_fault_t                    cfg_i,
    input  timebase_t                     timebase_i,
    input  seq_ctrl_t                     seq_i,
    input  logic                          enable_i,
    input  logic                          clear_i,
    input  source_mask_t                  trip_i,
    output fault_resp_e  [NumSources-1:0] applied_o,
    output logic                          rearm_o,
    output fault_ctrl_t                   ctrl_o
);

  localparam int unsigned RetryW = 4;
  localparam int unsigned TimerW = 16;
  localparam int unsigned RegulateW = $clog2(RetryClearPeriods + 1);
  localparam logic [RegulateW-1:0] RegulateFull = RegulateW'(RetryClearPeriods);

  fault_resp_e [NumSources-1:0] applied;
  logic                         enable_q;
  logic                         enable_fall;
  logic                         clear;
  logic                         latch_trip;
  logic                         hiccup_trip;
  logic                         start;
  logic                         wait_end;
  phase_mask_t                  off_set;
  logic                         latched_d;
  logic                         latched_q;
  logic                         wait_d;
  logic                         wait_q;
  phase_mask_t                  off_d;
  phase_mask_t                  off_q;
  logic        [    TimerW-1:0] timer_q;
  logic        [    RetryW-1:0] retry_q;
  logic        [ RegulateW-1:0] regulate_q;
  logic                         retry_clear;
  logic                         wait_stays;
  logic                         latch_stays;
  logic        [    RetryW-1:0] retry_now;
  phase_mask_t                  kill_q;
  logic                         fault_q;
  logic                         restart_q;

  // Check parameters
  if (RetryClearPeriods < 1) begin : gen_period_error
    $error("qd_fault_resp needs RetryClearPeriods of at least 1");
  end

  // Turn the table entry of each source into the response it applies now
  always_comb begin
    for (int s = 0; s < NumSources; s++) begin
      fault_resp_e table_entry;
      table_entry = fault_resp_e'(cfg_i.response[3*int'(source_code(s))+:3]);
      unique case (table_entry)
        RespIgnore: applied[s] = RespIgnore;
        RespWarn: applied[s] = RespWarn;
        RespPhaseOff: applied[s] = source_per_phase(s) ? RespPhaseOff : RespLatch;
        RespHiccup: begin
          if (wait_stays || latch_stays || (retry_now < cfg_i.retry_limit)) begin
            applied[s] = RespHiccup;
          end else begin
            applied[s] = RespLatch;
          end
        end
        default: applied[s] = RespLatch;
      endcase
    end
  end

  // Collect the actions of this clock
  always_comb begin
    latch_trip  = 1'b0;
    hiccup_trip = 1'b0;
    off_set     = '0;
    for (int s = 0; s < NumSources; s++) begin
      if (trip_i[s]) begin
        if (applied[s] == RespLatch) begin
          latch_trip = 1'b1;
        end
        if (applied[s] == RespHiccup) begin
          hiccup_trip = 1'b1;
        end
        if (applied[s] == RespPhaseOff) begin
          off_set[source_phase(s)] = 1'b1;
        end
      end
    end
  end

  assign enable_fall = enable_q && !enable_i;
  assign clear       = clear_i || enable_fall;
  assign wait_end    = wait_q && timebase_i.master_start && (timer_q == TimerW'(1));

  // A re-arm that meets a present fault sees the state after this edge, so a clear or an ending
  // wait never leaves a re-tripped hiccup source without its wait
  assign wait_stays  = wait_q && !wait_end && !enable_fall;
  assign latch_stays = latched_q && !clear;
  assign retry_now   = clear ? '0 : retry_q;
  assign start       = hiccup_trip && !wait_stays && !latch_stays && !latch_trip;
  assign retry_clear = (regulate_q == RegulateFull);

  assign latched_d   = (latched_q && !clear) || latch_trip;
  assign wait_d      = start || (wait_q && !wait_end && !latch_trip && !enable_fall);
  assign off_d       = (clear ? '0 : off_q) | off_set;

  // State, timers and the kill register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q   <= 1'b0;
      latched_q  <= 1'b0;
      wait_q     <= 1'b0;
      off_q      <= '0;
      timer_q    <= '0;
      retry_q    <= '0;
      regulate_q <= '0;
      kill_q     <= '0;
      fault_q    <= 1'b0;
      restart_q  <= 1'b0;
    end else begin
      enable_q  <= enable_i;
      latched_q <= latched_d;
      wait_q    <= wait_d;
      off_q     <= off_d;
      kill_q    <= {NumPhases{latched_d || wait_d}} | off_d;
      fault_q   <= latched_d || wait_d;
      restart_q <= wait_end && !latch_trip && !enable_fall && !start;

      if (start) begin
        timer_q <= (cfg_i.hiccup_time == '0) ? TimerW'(1) : cfg_i.hiccup_time;
      end else if (wait_q && timebase_i.master_start) begin
        timer_q <= timer_q - 1'b1;
      end

      retry_q <= ((clear || retry_clear) ? '0 : retry_q) + RetryW'(start);

      if ((seq_i.state != SeqRegulate) || start) begin
        regulate_q <= '0;
      end else if (timebase_i.master_start && !retry_clear) begin
        regulate_q <= regulate_q + 1'b1;
      end
    end
  end

  assign applied_o      = applied;
  assign rearm_o        = clear || restart_q;

  assign ctrl_o.kill    = kill_q;
  assign ctrl_o.allowed = ~off_q;
  assign ctrl_o.hiccup  = wait_q;
  assign ctrl_o.restart = restart_q;
  assign ctrl_o.latched = latched_q;
  assign ctrl_o.fault   = fault_q;

  logic unused_inputs;
  assign unused_inputs = ^{timebase_i, seq_i, cfg_i};

  `QD_ASSERT_NEXT(FaultLatchKills_A, latch_trip, latched_q && kill_q == '1 && fault_q)
  `QD_ASSERT_NEXT(FaultHiccupKills_A, start, wait_q && kill_q == '1 && fault_q)
  `QD_ASSERT_NEXT(FaultPhaseOffKills_A, off_set != '0, (kill_q & $past(off_set)) == $past(off_set)
                  && (ctrl_o.allowed & $past(off_set)) == '0)
  `QD_ASSERT_NEXT(FaultLatchHolds_A, latched_q && !clear_i && !enable_fall, latched_q)
  `QD_ASSERT_IMPL(FaultRetryBound_A, start, retry_now < cfg_i.retry_limit)
  `QD_ASSERT(FaultLatchOrWait_A, !(latched_q && wait_q))
  `QD_ASSERT(FaultOutputs_A,
             fault_q == (latched_q || wait_q) && kill_q == ({NumPhases{fault_q}} | off_q))
  `QD_ASSERT_NEXT(FaultRestartAfterWait_A, !wait_q, !restart_q)
  `QD_ASSERT_IMPL(FaultWaitTimer_A, wait_q, timer_q != '0)
  `QD_ASSERT_KNOWN(FaultRespKnown_A, {ctrl_o, applied_o})

endmodule
