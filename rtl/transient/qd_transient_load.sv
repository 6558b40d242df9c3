// Load-dependent duty term

`include "qd_assert.svh"

module qd_transient_load
  import qd_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  phase_current_t [NumPhases-1:0] current_i,
    input  vin_gain_t                      gain_i,
    input  phase_mask_t                    active_i,
    input  dead_t                          dead_rise_i,
    input  period_t                        period_i,
    input  logic                           restart_i,
    output logic                           fresh_o,
    output logic signed    [    DutyW-1:0] term_o
);

  localparam int unsigned ZeroCode = 2 ** (IphCodeW - 1);
  localparam int unsigned PairW = IphCodeW + 2;
  localparam int unsigned SumW = IphCodeW + 4;
  localparam int unsigned RecipW = 16;
  localparam int unsigned PeriodShift = 5;
  localparam int unsigned PeriodEntries = 2 ** (PeriodW - PeriodShift);
  localparam int unsigned PeriodLow = 16;
  localparam int unsigned PeriodRecipW = 12;
  localparam int unsigned PhaseRecipW = 16;
  localparam int unsigned PhaseRecipShift = 15;
  localparam int unsigned MeanW = IphCodeW + 2;
  localparam int unsigned DropW = 16;
  localparam int unsigned DropShift = 4;
  localparam int unsigned ResistShift = 22;
  localparam int unsigned DeadSumW = DeadW + PeriodRecipW + 3;
  localparam int unsigned DeadFracW = 8;
  localparam int unsigned TermW = DutyW + 2;
  localparam int unsigned PhaseCountW = 3;
  localparam int unsigned FreshCount = 2;
  localparam int unsigned FreshW = 2;
  localparam logic [DeadW-1:0] DeadFloor = DeadW'(16);

  // Phase resistance of the stage in 1/128000 duty per phase-current unit at 1 V of Vin. The
  // winding (1.0 mOhm) and the switches weighted at the nominal duty (1.0 and 1.35 mOhm) give
  // 3.4 mOhm, and one current unit of the mean (peak + valley - 1024) is 31.25 mA.
  localparam int unsigned ResistCoef = 435;

  typedef logic [PeriodEntries-1:0][PeriodRecipW-1:0] period_table_t;

  // Clocks per period as 2^20 / P at the middle of each entry, round(2^20 / (32 i + 16))
  function automatic period_table_t period_table();
    period_table_t table_value;
    for (int i = 0; i < PeriodEntries; i++) begin
      longint middle;
      middle = (i < PeriodLow) ? 64'd32 * PeriodLow + 16 : 64'd32 * i + 16;
      table_value[i] = PeriodRecipW'(((64'd1 << 21) / middle + 1) / 2);
    end
    return table_value;
  endfunction

  // Only the entry of the period is needed
  logic unused_period;
  assign unused_period = ^period_i[PeriodShift-1:0];
  localparam period_table_t PeriodTable = period_table();

  // Reciprocal of the active phase count, round(2^15 / N)
  localparam count_recip_table_t PhaseTable = count_reciprocal_table(PhaseRecipShift);

  // Keep the newest untainted valley and peak of each phase, and count fresh samples
  iph_code_t   [NumPhases-1:0]             valley_q;
  iph_code_t   [NumPhases-1:0]             peak_q;
  logic        [NumPhases-1:0][FreshW-1:0] fresh_count_q;
  phase_mask_t                             fresh_mask;

  for (genvar k = 0; k < NumPhases; k++) begin : g_phase
    logic clean;

    assign clean = current_i[k].valid && !current_i[k].valley_tainted && !current_i[k].peak_tainted;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valley_q[k]      <= iph_code_t'(ZeroCode);
        peak_q[k]        <= iph_code_t'(ZeroCode);
        fresh_count_q[k] <= '0;
      end else begin
        if (current_i[k].valid && !current_i[k].valley_tainted) begin
          valley_q[k] <= current_i[k].valley;
        end
        if (current_i[k].valid && !current_i[k].peak_tainted) begin
          peak_q[k] <= current_i[k].peak;
        end
        if (restart_i) begin
          fresh_count_q[k] <= '0;
        end else if (clean && fresh_count_q[k] != FreshW'(FreshCount)) begin
          fresh_count_q[k] <= fresh_count_q[k] + FreshW'(1);
        end
      end
    end

    assign fresh_mask[k] = fresh_count_q[k] == FreshW'(FreshCount);
  end

  assign fresh_o = ((fresh_mask | ~active_i) == '1) && !restart_i;

  // Sum the phase currents in pairs and count the negative valleys
  logic signed [      PairW-1:0] phase_term       [  NumPhases];
  logic signed [      PairW-1:0] pair_q           [NumPhases/2];
  logic        [PhaseCountW-1:0] active_count_q;
  logic        [PhaseCountW-1:0] negative_count_q;
  phase_mask_t                   negative;

  for (genvar k = 0; k < NumPhases; k++) begin : g_term
    assign phase_term[k] = active_i[k] ? $signed(
        PairW'(peak_q[k]) + PairW'(valley_q[k]) - PairW'(2 * ZeroCode)
    ) : '0;
    assign negative[k] = active_i[k] && (valley_q[k] < iph_code_t'(ZeroCode));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumPhases / 2; i++) pair_q[i] <= '0;
      active_count_q   <= '0;
      negative_count_q <= '0;
    end else begin
      for (int i = 0; i < NumPhases / 2; i++) pair_q[i] <= phase_term[2*i] + phase_term[2*i+1];
      active_count_q   <= PhaseCountW'($countones(active_i));
      negative_count_q <= PhaseCountW'($countones(negative));
    end
  end

  // Look up the reciprocal of the count and total the current
  logic signed [        SumW-1:0] sum_q;
  logic        [ PhaseRecipW-1:0] phase_recip_q;
  logic        [PeriodRecipW-1:0] period_recip_q;
  dead_t                          dead_q;
  logic        [ PhaseCountW-1:0] negative_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q          <= '0;
      phase_recip_q  <= '0;
      period_recip_q <= '0;
      dead_q         <= '0;
      negative_b_q   <= '0;
    end else begin
      sum_q          <= SumW'(pair_q[0]) + SumW'(pair_q[1]) + SumW'(pair_q[2]);
      phase_recip_q  <= PhaseRecipW'(PhaseTable[active_count_q]);
      period_recip_q <= PeriodTable[period_i[PeriodW-1:PeriodShift]];
      dead_q         <= (dead_rise_i > DeadFloor) ? dead_rise_i : DeadFloor;
      negative_b_q   <= negative_count_q;
    end
  end

  // Form the mean phase current and the dead-time duty of one phase
  logic signed [             MeanW-1:0] mean_q;
  logic        [DeadW+PeriodRecipW-1:0] dead_duty_q;
  logic        [       PhaseRecipW-1:0] phase_recip_c_q;
  logic        [       PhaseCountW-1:0] negative_c_q;
  logic signed [    SumW+PhaseRecipW:0] mean_product;

  assign mean_product = $signed(sum_q) * $signed({1'b0, phase_recip_q});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mean_q          <= '0;
      dead_duty_q     <= '0;
      phase_recip_c_q <= '0;
      negative_c_q    <= '0;
    end else begin
      mean_q          <= MeanW'(mean_product >>> PhaseRecipShift);
      dead_duty_q     <= (DeadW + PeriodRecipW)'(dead_q) * (DeadW + PeriodRecipW)'(period_recip_q);
      phase_recip_c_q <= phase_recip_q;
      negative_c_q    <= negative_b_q;
    end
  end

  // Scale the resistive drop, weigh the negative valleys
  logic signed [      DropW-1:0] drop_q;
  logic        [   DeadSumW-1:0] dead_total_q;
  logic        [PhaseRecipW-1:0] phase_recip_d_q;
  logic signed [     MeanW+10:0] drop_product;

  assign drop_product = $signed(mean_q) * $signed((MeanW + 11)'(ResistCoef));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q          <= '0;
      dead_total_q    <= '0;
      phase_recip_d_q <= '0;
    end else begin
      drop_q          <= DropW'(drop_product >>> DropShift);
      dead_total_q    <= DeadSumW'(dead_duty_q) * DeadSumW'(negative_c_q);
      phase_recip_d_q <= phase_recip_c_q;
    end
  end

  // Divide the drop by the nominal Vin and the dead time by the phase count
  localparam int unsigned DeadDutyW = DeadSumW - DeadFracW;

  logic signed [           DropW+RecipW:0] resist_product;
  logic signed [                TermW-1:0] resist_q;
  logic        [DeadDutyW+PhaseRecipW-1:0] dead_product;
  logic        [                TermW-1:0] dead_avg_q;

  assign resist_product = $signed(drop_q) * $signed({1'b0, RecipW'(VinNominalRecip)});
  assign dead_product = (DeadDutyW + PhaseRecipW)'(dead_total_q >> DeadFracW) *
      (DeadDutyW + PhaseRecipW)'(phase_recip_d_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resist_q   <= '0;
      dead_avg_q <= '0;
    end else begin
      resist_q   <= TermW'(resist_product >>> ResistShift);
      dead_avg_q <= TermW'(dead_product >> PhaseRecipShift);
    end
  end

  // Carry the dead-time duty over to u through the Vin gain
  localparam int unsigned GainProductW = (TermW + 1) + (VinGainW + 1);

  logic signed [GainProductW-1:0] dead_gain_product;
  logic                           dead_gain_valid;
  logic signed [       TermW-1:0] resist_e_q;
  logic signed [       TermW-1:0] resist_f_q;
  vin_gain_t                      gain_q;

  // Register the gain here, because its buffer tree in qd_comp takes about 300 ps of the clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= '0;
    end else begin
      gain_q <= gain_i;
    end
  end

  qd_mul_2s #(
      .AWidth(TermW + 1),
      .BWidth(VinGainW + 1)
  ) u_dead_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (1'b1),
      .a_i      ($signed({1'b0, dead_avg_q})),
      .b_i      ($signed({1'b0, gain_q})),
      .valid_o  (dead_gain_valid),
      .product_o(dead_gain_product)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resist_e_q <= '0;
      resist_f_q <= '0;
    end else begin
      resist_e_q <= resist_q;
      resist_f_q <= resist_e_q;
    end
  end

  // Subtract the dead-time gain and limit to a duty word
  localparam logic signed [TermW-1:0] TermMax = TermW'(2 ** (DutyW - 1) - 1);
  localparam logic signed [TermW-1:0] TermMin = -TermMax - 1;

  localparam int unsigned WideW = TermW + 2;

  logic signed [WideW-1:0] dead_scaled;
  logic signed [WideW-1:0] term;
  logic signed [DutyW-1:0] term_q;

  assign dead_scaled = WideW'(dead_gain_product >>> VinRatioFracW);
  assign term = WideW'(resist_f_q) - dead_scaled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_q <= '0;
    end else if (!dead_gain_valid) begin
      term_q <= '0;
    end else if (term > WideW'(TermMax)) begin
      term_q <= DutyW'(TermMax);
    end else if (term < WideW'(TermMin)) begin
      term_q <= DutyW'(TermMin);
    end else begin
      term_q <= DutyW'(term);
    end
  end

  assign term_o = term_q;

  `QD_ASSERT(TrnLoadPhaseCount_A, negative_count_q <= active_count_q)
  `QD_ASSERT_KNOWN(TrnLoadKnown_A, {fresh_o, term_o})

endmodule
