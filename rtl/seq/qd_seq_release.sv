// Sequencer diode-emulation release

`include "qd_assert.svh"

module qd_seq_release
  import qd_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          start_i,
    input  phase_timing_t [NumPhases-1:0] timing_i,
    input  phase_mask_t                   hs_i,
    input  phase_mask_t                   armed_i,
    output phase_mask_t                   released_o,
    output logic                          done_o
);

  // Steps of one channel
  typedef enum logic [2:0] {
    ReleaseHold   = 3'd0,
    ReleaseUpdate = 3'd1,
    ReleaseStart  = 3'd2,
    ReleasePulse  = 3'd3,
    ReleaseLate   = 3'd4,
    ReleaseDone   = 3'd5
  } release_step_e;

  localparam int unsigned GuardClocks = 3;

  release_step_e [  NumPhases-1:0] step_q;
  release_step_e [  NumPhases-1:0] step_d;
  logic          [GuardClocks-1:0] guard_q;
  phase_mask_t                     released;
  logic                            unused_timing;

  // Delay the start past the next-duty write of the last preload word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_q <= '0;
    end else if (clear_i) begin
      guard_q <= '0;
    end else begin
      guard_q <= {guard_q[GuardClocks-2:0], start_i};
    end
  end

  // Follow each channel to its first pulse on the preloaded duty
  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      step_d[k] = step_q[k];
      if (clear_i) begin
        step_d[k] = ReleaseHold;
      end else if (step_q[k] != ReleaseHold && step_q[k] != ReleaseDone && !armed_i[k]) begin
        step_d[k] = ReleaseDone;
      end else begin
        unique case (step_q[k])
          ReleaseHold: begin
            if (guard_q[GuardClocks-1]) step_d[k] = ReleaseUpdate;
          end
          ReleaseUpdate: begin
            if (!timing_i[k].run) step_d[k] = ReleaseDone;
            else if (timing_i[k].update) step_d[k] = ReleaseStart;
          end
          ReleaseStart: begin
            if (timing_i[k].period_start) step_d[k] = ReleasePulse;
          end
          ReleasePulse: begin
            if (hs_i[k]) step_d[k] = ReleaseDone;
            else if (timing_i[k].period_start) step_d[k] = ReleaseLate;
          end
          ReleaseLate: begin
            if (hs_i[k] || timing_i[k].period_start) step_d[k] = ReleaseDone;
          end
          ReleaseDone: step_d[k] = ReleaseDone;
          default: step_d[k] = ReleaseHold;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= {NumPhases{ReleaseHold}};
    end else begin
      step_q <= step_d;
    end
  end

  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      released[k] = step_q[k] == ReleaseDone;
    end
  end

  always_comb begin
    unused_timing = 1'b0;
    for (int k = 0; k < NumPhases; k++) begin
      unused_timing ^= ^{timing_i[k].next_rise_valid, timing_i[k].next_rise,
                         timing_i[k].next_fall_valid, timing_i[k].next_fall, timing_i[k].on_time};
    end
  end

  assign released_o = released;
  assign done_o = released == '1;

  for (genvar k = 0; k < NumPhases; k++) begin : gen_checks
    `QD_ASSERT(SeqReleaseLegal_A,
               step_q[k] inside {ReleaseHold, ReleaseUpdate, ReleaseStart,
                                                   ReleasePulse, ReleaseLate, ReleaseDone})
    `QD_ASSERT_NEXT(SeqReleaseCleared_A, clear_i, step_q[k] == ReleaseHold)
  end

  `QD_ASSERT_NEXT(SeqReleaseAfterStart_A,
                  guard_q == '0 && !start_i && step_q == {NumPhases{ReleaseHold}},
                  step_q == {NumPhases{ReleaseHold}})

endmodule
