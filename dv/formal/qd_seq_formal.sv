// Sequencer proof wrapper

`include "qd_assert.svh"

module qd_seq_formal
  import qd_pkg::*;
#(
    parameter int unsigned        MasterPeriod = 2,
    parameter logic        [15:0] StopStepMin  = 16'hF000,
    parameter int unsigned        OffBound     = 40
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input cfg_seq_t                      cfg_i,
    input ref_t                          target_i,
    input logic                          enable_i,
    input fault_ctrl_t                   fault_i,
    input vout_sample_t                  vout_i,
    input aux_sample_t                   aux_i,
    input vout_code_t                    track_code_i,
    input logic                          track_valid_i,
    input timebase_t                     timebase_i,
    input phase_timing_t [NumPhases-1:0] timing_i,
    input phase_mask_t                   hs_i,
    input phase_mask_t                   armed_i,
    input duty_word_t                    duty_i,
    input logic                          transient_i
);

  localparam int unsigned MasterCountW = $clog2(MasterPeriod);
  localparam int unsigned CalmW = $clog2(OffBound + 1);

  seq_ctrl_t                      ctrl;
  phase_mask_t                    diode_emulation;
  preload_t                       preload;
  timebase_t                      timebase;
  logic        [MasterCountW-1:0] period_q;

  // Shrink the master period to a few clocks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= '0;
    end else begin
      period_q <= (period_q == MasterCountW'(MasterPeriod - 1)) ? '0 : period_q + 1'b1;
    end
  end

  always_comb begin
    timebase = timebase_i;
    timebase.master_start = period_q == '0;
  end

  qd_seq #(
      .FillSamples (1),
      .PreloadWords(2),
      .PgoodCountW (2)
  ) u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .target_i         (target_i),
      .enable_i         (enable_i),
      .fault_i          (fault_i),
      .vout_i           (vout_i),
      .aux_i            (aux_i),
      .track_code_i     (track_code_i),
      .track_valid_i    (track_valid_i),
      .timebase_i       (timebase),
      .timing_i         (timing_i),
      .hs_i             (hs_i),
      .armed_i          (armed_i),
      .duty_i           (duty_i),
      .transient_i      (transient_i),
      .ctrl_o           (ctrl),
      .diode_emulation_o(diode_emulation),
      .preload_o        (preload)
  );

  // Past values
  logic                   past_valid_q;
  seq_state_e             past_state_q;
  logic                   past_restart_q;
  logic                   retrip_q;
  logic                   calm;
  logic       [CalmW-1:0] calm_q;

  // Count clocks with enable low, no fault and a stop step of at least StopStepMin
  assign calm = !enable_i && !fault_i.hiccup && !fault_i.latched && cfg_i.stop_step >= StopStepMin;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q   <= 1'b0;
      past_state_q   <= SeqOff;
      past_restart_q <= 1'b0;
      retrip_q       <= 1'b0;
      calm_q         <= '0;
    end else begin
      past_valid_q <= 1'b1;
      past_state_q <= ctrl.state;
      past_restart_q <= fault_i.restart;
      retrip_q       <= past_restart_q && fault_i.hiccup && !fault_i.restart && !fault_i.latched &&
          ctrl.state == SeqPrebias;
      if (!calm) begin
        calm_q <= '0;
      end else if (calm_q != CalmW'(OffBound)) begin
        calm_q <= calm_q + 1'b1;
      end
    end
  end

  logic legal;
  logic run_state;
  logic rearm_entry;
  logic retrip_waits;
  logic emulation_soft_start;

  assign legal = ctrl.state inside {SeqOff, SeqPrebias, SeqSoftStart, SeqRegulate, SeqSoftStop,
                                    SeqHiccupWait, SeqLatched};
  assign run_state = ctrl.state inside {SeqSoftStart, SeqRegulate, SeqSoftStop};
  assign rearm_entry = past_valid_q && ctrl.state == SeqSoftStart && past_state_q == SeqPrebias;
  assign retrip_waits = !retrip_q || ctrl.state == SeqHiccupWait;
  assign emulation_soft_start = diode_emulation == '0 || ctrl.state == SeqSoftStart ||
      (ctrl.state == SeqSoftStop && !ctrl.follow);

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
`ifdef SEQ_STOP
      seq_off_bound : assert (calm_q != CalmW'(OffBound) || ctrl.state == SeqOff);
`else
      seq_legal : assert (legal);
      seq_run_off : assert (ctrl.run == run_state);
      seq_rearm_entry : assert (ctrl.rearm == rearm_entry);
      seq_pgood_regulate : assert (!ctrl.pgood || ctrl.state == SeqRegulate);
      seq_retrip_waits : assert (retrip_waits);
      seq_emulation_soft_start : assert (emulation_soft_start);
`endif
    end
  end
`else
  `QD_ASSERT(SeqFormalLegal_A, legal)
  `QD_ASSERT(SeqFormalRunOff_A, ctrl.run == run_state)
  `QD_ASSERT(SeqFormalRearmEntry_A, ctrl.rearm == rearm_entry)
  `QD_ASSERT(SeqFormalPgoodRegulate_A, !ctrl.pgood || ctrl.state == SeqRegulate)
  `QD_ASSERT(SeqFormalOffBound_A, calm_q != CalmW'(OffBound) || ctrl.state == SeqOff)
  `QD_ASSERT(SeqFormalRetripWaits_A, retrip_waits)
  `QD_ASSERT(SeqFormalEmulation_A, emulation_soft_start)
`endif

  logic unused_preload;
  assign unused_preload = ^preload;

endmodule
