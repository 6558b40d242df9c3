// Compensator input voltage path

`include "qd_assert.svh"

module qd_comp_vin
  import qd_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  aux_sample_t aux_i,
    input  logic        hold_i,
    input  aux_code_t   jump_i,
    input  aux_code_t   low_i,
    input  duty_t       duty_min_i,
    input  duty_t       duty_max_i,
    output vin_ratio_t  ratio_o,
    output vin_gain_t   gain_o,
    output duty_t       limit_min_o,
    output duty_t       limit_max_o
);

  localparam int unsigned CountW = $clog2(VinEscapeRun + 1);
  localparam int unsigned IndexW = $clog2(VinRatioEntries);
  localparam int unsigned StepW = VinRatioW - 2;
  localparam int unsigned StepProductW = StepW + VinRatioStepW;
  localparam int unsigned GainProductW = (AuxCodeW + 1) + (VinInverseW + 1);
  localparam int unsigned LimitProductW = (DutyW + 1) + (VinGainW + 1);
  localparam aux_code_t RailHigh = '1;
  localparam vin_ratio_t RatioOne = vin_ratio_t'(1 << VinRatioFracW);
  localparam vin_gain_t GainOne = vin_gain_t'(1 << VinRatioFracW);

  typedef logic [VinRatioEntries-1:0][VinRatioW-1:0] ratio_table_t;

  function automatic ratio_table_t ratio_table();
    ratio_table_t table_value;
    for (int i = 0; i < VinRatioEntries; i++) begin
      table_value[i] = vin_ratio_entry(i);
    end
    return table_value;
  endfunction

  typedef logic [VinRatioEntries-2:0][StepW-1:0] slope_table_t;

  // Keep the difference to the next entry beside each entry, so no subtraction follows the lookup
  function automatic slope_table_t slope_table();
    slope_table_t table_value;
    for (int i = 0; i < VinRatioEntries - 1; i++) begin
      table_value[i] = StepW'(vin_ratio_entry(i) - vin_ratio_entry(i + 1));
    end
    return table_value;
  endfunction

  localparam ratio_table_t RatioTable = ratio_table();
  localparam slope_table_t SlopeTable = slope_table();

  // Check the table against its step field
  if (RatioTable[0] - RatioTable[1] >= (1 << StepW)) begin : gen_step_error
    $error("qd_comp_vin needs a wider interpolation step");
  end

  aux_code_t   [VinTaps-1:0] tap_q;
  logic                      seeded_q;
  logic        [ CountW-1:0] jump_count_q;
  logic signed [ AuxCodeW:0] change;
  logic                      candidate;
  logic                      plausible;
  logic                      escape;

  // Take clean Vin codes off the rails
  assign candidate = aux_i.valid && (aux_i.chan == AuxVin) && !aux_i.tainted && !hold_i &&
      (aux_i.code != '0) && (aux_i.code != RailHigh);

  assign change = $signed({1'b0, aux_i.code}) - $signed({1'b0, tap_q[0]});
  assign plausible = (change[AuxCodeW] ? -change : change) <= $signed({1'b0, jump_i});
  assign escape = jump_count_q == CountW'(VinEscapeRun - 1);

  // Shift, reseed or count a jump
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_q        <= {VinTaps{aux_code_t'(VinNominal)}};
      seeded_q     <= 1'b0;
      jump_count_q <= '0;
    end else if (candidate) begin
      seeded_q <= 1'b1;
      if (!seeded_q || (!plausible && escape)) begin
        tap_q        <= {VinTaps{aux_i.code}};
        jump_count_q <= '0;
      end else if (plausible) begin
        tap_q        <= {tap_q[VinTaps-2:0], aux_i.code};
        jump_count_q <= '0;
      end else begin
        jump_count_q <= jump_count_q + CountW'(1);
      end
    end
  end

  // Take the smaller of the last two steps when both point the same way
  logic signed [AuxCodeW:0] newer_step;
  logic signed [AuxCodeW:0] older_step;
  logic signed [AuxCodeW:0] trend;

  assign newer_step = $signed({1'b0, tap_q[0]}) - $signed({1'b0, tap_q[1]});
  assign older_step = $signed({1'b0, tap_q[1]}) - $signed({1'b0, tap_q[2]});

  always_comb begin
    if (newer_step[AuxCodeW] != older_step[AuxCodeW]) begin
      trend = '0;
    end else if (!newer_step[AuxCodeW]) begin
      trend = (newer_step < older_step) ? newer_step : older_step;
    end else begin
      trend = (newer_step > older_step) ? newer_step : older_step;
    end
  end

  // Extrapolate the newest code and clamp it to the input range. The code is up to a master
  // period old when a duty word uses it, so a steady ramp is carried forward by half a step.
  localparam int unsigned RawW = AuxCodeW + 2;

  aux_code_t                code_q;
  logic signed [AuxCodeW:0] trend_q;
  aux_code_t                low_q;
  aux_code_t                vin_q;
  logic signed [  RawW-1:0] half_trend;
  logic                     toward_zero;
  logic signed [  RawW-1:0] raw;

  // Halve toward zero, so a rise and a fall of the same size are treated alike
  assign half_trend = {trend_q[AuxCodeW], trend_q[AuxCodeW], trend_q[AuxCodeW:1]};
  assign toward_zero = trend_q[AuxCodeW] && trend_q[0];
  assign raw = $signed({2'b00, code_q}) + half_trend + $signed({{(RawW - 1) {1'b0}}, toward_zero});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q  <= aux_code_t'(VinNominal);
      trend_q <= '0;
      low_q   <= aux_code_t'(VinFloor);
      vin_q   <= aux_code_t'(VinNominal);
    end else begin
      code_q  <= tap_q[0];
      trend_q <= trend;
      if (low_i > aux_code_t'(VinTop)) begin
        low_q <= aux_code_t'(VinTop);
      end else if (low_i > aux_code_t'(VinFloor)) begin
        low_q <= low_i;
      end else begin
        low_q <= aux_code_t'(VinFloor);
      end
      if (raw > $signed(RawW'(VinTop))) begin
        vin_q <= aux_code_t'(VinTop);
      end else if (raw < $signed({2'b00, low_q})) begin
        vin_q <= low_q;
      end else begin
        vin_q <= aux_code_t'(raw);
      end
    end
  end

  // Look up the entry and its slope
  aux_code_t                      offset;
  logic       [       IndexW-1:0] index;
  vin_ratio_t                     entry_q;
  logic       [        StepW-1:0] slope_q;
  logic       [VinRatioStepW-1:0] fraction_q;
  vin_ratio_t                     base_q;
  logic       [        StepW-1:0] step_q;
  vin_ratio_t                     ratio_q;

  assign offset = vin_q - aux_code_t'(VinFloor);
  assign index  = IndexW'(offset >> VinRatioStepW);

  // Interpolate and subtract the step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q    <= RatioOne;
      slope_q    <= '0;
      fraction_q <= '0;
      base_q     <= RatioOne;
      step_q     <= '0;
      ratio_q    <= RatioOne;
    end else begin
      entry_q <= RatioTable[index];
      slope_q <= SlopeTable[index];
      fraction_q <= offset[VinRatioStepW-1:0];
      base_q <= entry_q;
      step_q     <= StepW'((StepProductW'(slope_q) * StepProductW'(fraction_q) +
                            StepProductW'(1 << (VinRatioStepW - 1))) >> VinRatioStepW);
      ratio_q <= base_q - VinRatioW'(step_q);
    end
  end

  // Form the gain Vin / VinNominal from the code
  logic signed [GainProductW-1:0] gain_product;
  vin_gain_t                      gain_q;
  logic                           gain_valid;

  qd_mul_2s #(
      .AWidth(AuxCodeW + 1),
      .BWidth(VinInverseW + 1)
  ) u_gain_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (1'b1),
      .a_i      ($signed({1'b0, vin_q})),
      .b_i      ($signed({1'b0, VinInverseW'(VinInverse)})),
      .valid_o  (gain_valid),
      .product_o(gain_product)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= GainOne;
    end else if (gain_valid) begin
      gain_q <= VinGainW'(gain_product >>> VinRatioFracW);
    end
  end

  // Carry the duty limits back through the gain
  logic signed [LimitProductW-1:0] min_product;
  logic signed [LimitProductW-1:0] max_product;
  logic                            limit_valid;
  logic                            max_valid;
  duty_t                           limit_min_q;
  duty_t                           limit_max_q;

  qd_mul_2s #(
      .AWidth(DutyW + 1),
      .BWidth(VinGainW + 1)
  ) u_min_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (1'b1),
      .a_i      ($signed({1'b0, duty_min_i})),
      .b_i      ($signed({1'b0, gain_q})),
      .valid_o  (limit_valid),
      .product_o(min_product)
  );

  qd_mul_2s #(
      .AWidth(DutyW + 1),
      .BWidth(VinGainW + 1)
  ) u_max_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (1'b1),
      .a_i      ($signed({1'b0, duty_max_i})),
      .b_i      ($signed({1'b0, gain_q})),
      .valid_o  (max_valid),
      .product_o(max_product)
  );

  function automatic duty_t limit_of(logic signed [LimitProductW-1:0] product);
    logic [LimitProductW-VinRatioFracW-1:0] whole;
    whole = (LimitProductW - VinRatioFracW)'(product >>> VinRatioFracW);
    return (whole > (LimitProductW - VinRatioFracW)'({DutyW{1'b1}})) ? '1 : duty_t'(whole);
  endfunction

  // Raise the upper limit to the next code and one more. The ratio table is exact only to about
  // 6e-5, and the floor of the carried-back limit left the duty word up to 4 LSB below its clamp.
  localparam logic signed [LimitProductW-1:0] LimitRaise = LimitProductW'((2 << VinRatioFracW) - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_min_q <= '0;
      limit_max_q <= '0;
    end else if (limit_valid) begin
      limit_min_q <= limit_of(min_product);
      limit_max_q <= limit_of(max_product + LimitRaise);
    end
  end

  // Both limit multipliers run in step
  logic unused_max_valid;
  assign unused_max_valid = max_valid;

  assign ratio_o          = ratio_q;
  assign gain_o           = gain_q;
  assign limit_min_o      = limit_min_q;
  assign limit_max_o      = limit_max_q;

  // Filter and table checks
  `QD_ASSERT_NEXT(CompVinHeld_A, hold_i, tap_q == $past(tap_q))
  `QD_ASSERT(CompVinRange_A, (vin_q <= aux_code_t'(VinTop)) && ((vin_q >= $past(low_q)
             ) || (vin_q == aux_code_t'(VinTop))))
  `QD_ASSERT(CompRatioNominal_A,
             ($past(vin_q, 3)
             == aux_code_t'(VinNominal)) |-> ((ratio_q == RatioOne) && (gain_q == GainOne)))
  `QD_ASSERT(
      CompVinTrend_A,
      (trend == '0) || ((trend[AuxCodeW] == newer_step[AuxCodeW]) && (trend[AuxCodeW] == older_step[AuxCodeW])))
  `QD_ASSERT(CompJumpCount_A, jump_count_q < CountW'(VinEscapeRun))
  `QD_ASSERT_KNOWN(CompVinKnown_A, {ratio_o, gain_o, limit_min_o, limit_max_o})
  `QD_COVER(CompVinEscape_C, candidate && seeded_q && !plausible && escape)
  `QD_COVER(
      CompVinRail_C,
      aux_i.valid && (aux_i.chan == AuxVin) && !aux_i.tainted && ((aux_i.code == '0) || (aux_i.code == RailHigh)))
  `QD_COVER(CompVinHold_C, aux_i.valid && (aux_i.chan == AuxVin) && hold_i)

endmodule
