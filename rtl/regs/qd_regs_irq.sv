// Interrupt status and enable

`include "qd_assert.svh"

module qd_regs_irq
  import qd_pkg::*;
  import qd_regs_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  fault_event_t               fault_event_i,
    input  logic                       crc_mismatch_i,
    input  logic                       commit_i,
    input  logic                       pgood_i,
    input  phase_mask_t                missed_i,
    input  adc_fault_t                 adc_fault_i,
    input  logic                       log_overflow_i,
    input  logic                       transient_i,
    input  phase_mask_t                active_mask_i,
    input  logic                       clear_i,
    input  logic                       enable_wr_i,
    input  logic         [   RegW-1:0] wdata_i,
    input  logic         [  StrbW-1:0] strb_i,
    output logic         [IrqBits-1:0] status_o,
    output logic         [IrqBits-1:0] enable_o,
    output logic                       irq_o
);

  localparam int unsigned AdcFlagW = $bits(adc_fault_t) - 1;

  logic                       primed_q;
  logic                       pgood_q;
  logic                       transient_q;
  logic                       taint_run_q;
  logic        [AdcFlagW-1:0] adc_flags;
  logic        [AdcFlagW-1:0] adc_flags_q;
  phase_mask_t                active_mask_q;
  logic        [ IrqBits-1:0] set;
  logic        [    RegW-1:0] lanes;
  logic        [    RegW-1:0] enable_word;
  logic        [ IrqBits-1:0] clear_mask;
  logic        [ IrqBits-1:0] status_q;
  logic        [ IrqBits-1:0] enable_q;
  logic                       irq_q;

  // Stuck and missing flags, without the taint run
  assign adc_flags = {
    adc_fault_i.vout_stuck,
    adc_fault_i.vout_missing,
    adc_fault_i.iph_stuck,
    adc_fault_i.iph_missing,
    adc_fault_i.aux_stuck,
    adc_fault_i.aux_missing
  };

  // Remember the previous levels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primed_q      <= 1'b0;
      pgood_q       <= 1'b0;
      transient_q   <= 1'b0;
      taint_run_q   <= 1'b0;
      adc_flags_q   <= '0;
      active_mask_q <= '0;
    end else begin
      primed_q      <= 1'b1;
      pgood_q       <= pgood_i;
      transient_q   <= transient_i;
      taint_run_q   <= adc_fault_i.taint_run;
      adc_flags_q   <= adc_flags;
      active_mask_q <= active_mask_i;
    end
  end

  // Collect the events
  always_comb begin
    set = '0;
    set[IrqWarn] = fault_event_i.valid && (fault_event_i.response == RespWarn);
    set[IrqTrip]         = fault_event_i.valid && ((fault_event_i.response == RespPhaseOff) ||
                                                   (fault_event_i.response == RespHiccup) ||
                                                   (fault_event_i.response == RespLatch));
    set[IrqCrcErr] = crc_mismatch_i;
    set[IrqCommitDone] = commit_i;
    set[IrqPgoodRise] = primed_q && pgood_i && !pgood_q;
    set[IrqPgoodFall] = primed_q && !pgood_i && pgood_q;
    set[IrqMissedUpdate] = |missed_i;
    set[IrqTaintRun] = primed_q && adc_fault_i.taint_run && !taint_run_q;
    set[IrqLogOverflow] = log_overflow_i;
    set[IrqTransient] = primed_q && transient_i && !transient_q;
    set[IrqPhaseChange] = primed_q && (active_mask_i != active_mask_q);
    set[IrqAdcFault] = primed_q && |(adc_flags & ~adc_flags_q);
  end

  // Sticky status, a set beats a clear
  logic unused_upper;
  assign unused_upper = ^{fault_event_i.code, fault_event_i.phase, lanes[RegW-1:IrqBits],
                          enable_word[RegW-1:IrqBits]};

  assign lanes = strobe_mask(strb_i);
  assign clear_mask = clear_i ? (wdata_i[IrqBits-1:0] & lanes[IrqBits-1:0]) : '0;
  assign enable_word = apply_strobe(RegW'(enable_q), wdata_i, strb_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      enable_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= (status_q & ~clear_mask) | set;
      if (enable_wr_i) begin
        enable_q <= enable_word[IrqBits-1:0];
      end
      irq_q <= |(status_q & enable_q);
    end
  end

  assign status_o = status_q;
  assign enable_o = enable_q;
  assign irq_o    = irq_q;

  `QD_ASSERT_NEXT(SetWins_A, |set, (status_q & $past(set)) == $past(set))
  `QD_ASSERT_NEXT(IrqFollowsStatus_A, 1'b1, irq_q == |($past(status_q) & $past(enable_q)))
  `QD_ASSERT_KNOWN(IrqKnown_A, irq_q)

endmodule
