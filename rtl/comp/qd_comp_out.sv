// Compensator sum, round and clamp

`include "qd_assert.svh"

module qd_comp_out
  import qd_pkg::*;
#(
    parameter int unsigned ProductW = CoefW + ErrorW,
    parameter int unsigned HistoryFracW = 16,
    parameter int unsigned HistoryW = ErrorW + HistoryFracW
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic signed [ProductW-1:0] product_i,
    input  acc_t                       sum_i,
    input  tag_t                       tag_i,
    input  error_t                     error_i,
    input  logic                       preloaded_i,
    input  comp_hold_e                 hold_i,
    input  duty_t                      hold_duty_i,
    input  duty_t                      limit_min_i,
    input  duty_t                      limit_max_i,
    output duty_word_t                 duty_o,
    output logic                       duty_preload_o,
    output logic                       control_valid_o,
    output duty_t                      control_o,
    output logic                       limited_o,
    output comp_hold_e                 hold_o,
    output logic signed [HistoryW-1:0] history_o,
    output duty_t                      history_min_o,
    output duty_t                      history_max_o
);

  // Split of the 40-bit sum at the rounding point
  localparam int unsigned SplitW = CoefFracW;
  localparam int unsigned CarryW = 2;
  localparam int unsigned HighW = AccW - SplitW;
  localparam int unsigned ProductHighW = ProductW - SplitW;
  localparam int unsigned LevelW = ((ProductHighW > HighW) ? ProductHighW : HighW) + 1;
  localparam int unsigned DropW = SplitW - HistoryFracW;
  localparam int unsigned ValueW = DutyW + HistoryFracW;
  localparam int unsigned MarginW = DutyW + 1;

  logic        [        SplitW:0] low_sum;
  logic                           low_carry_q;
  logic        [      SplitW-1:0] low_q;
  logic signed [ProductHighW-1:0] product_high_q;
  logic                           low_valid_q;
  logic        [      CarryW-1:0] round_carry;
  logic signed [      LevelW-1:0] level_d;
  logic signed [      LevelW-1:0] level_q;
  logic signed [      LevelW-1:0] floor_d;
  logic signed [      LevelW-1:0] floor_q;
  logic        [HistoryFracW-1:0] fraction_q;
  logic                           fraction_nonzero_q;
  logic                           level_valid_q;
  logic                           hold_high_q;
  logic                           hold_low_q;
  logic signed [      LevelW-1:0] held_level;
  logic                           held;
  duty_t                          held_duty;
  logic signed [      LevelW-1:0] duty_min_level;
  logic signed [      LevelW-1:0] duty_max_level;
  duty_t                          duty_d;
  duty_t                          duty_q;
  logic        [      ValueW-1:0] history_d;
  logic        [      ValueW-1:0] history_q;
  logic                           duty_valid_q;
  logic        [      ValueW-1:0] history_min;
  logic        [      ValueW-1:0] history_max;
  duty_word_t                     out_q;
  logic                           out_preload_q;
  logic                           at_max_q;
  logic                           near_max;
  logic                           near_min;
  logic                           limited_q;
  duty_t                          used_min_q;
  duty_t                          used_max_q;

  // Add the low halves
  assign low_sum = {1'b0, sum_i[SplitW-1:0]} + {1'b0, product_i[SplitW-1:0]};

  // Add the high halves, once rounded and once floored
  assign round_carry = {1'b0, low_carry_q} + {1'b0, low_q[SplitW-1]};

  assign level_d = LevelW'($signed(
      sum_i[AccW-1:SplitW]
  )) + LevelW'(product_high_q) + $signed(
      {{(LevelW - CarryW) {1'b0}}, round_carry}
  );

  assign floor_d = LevelW'($signed(
      sum_i[AccW-1:SplitW]
  )) + LevelW'(product_high_q) + $signed(
      {{(LevelW - 1) {1'b0}}, low_carry_q}
  );

  // Keep the held value while the error still points past its limit
  assign held_level = $signed({{(LevelW - DutyW) {1'b0}}, hold_duty_i});
  assign held = (hold_high_q && (floor_q < held_level)) ||
      (hold_low_q && ((floor_q > held_level) || ((floor_q == held_level) && fraction_nonzero_q)));

  always_comb begin
    if (hold_duty_i > limit_max_i) begin
      held_duty = limit_max_i;
    end else if (hold_duty_i < limit_min_i) begin
      held_duty = limit_min_i;
    end else begin
      held_duty = hold_duty_i;
    end
  end

  // Clamp to the limits of u, upper limit first
  assign duty_min_level = $signed({{(LevelW - DutyW) {1'b0}}, limit_min_i});
  assign duty_max_level = $signed({{(LevelW - DutyW) {1'b0}}, limit_max_i});

  always_comb begin
    if (held) begin
      duty_d = held_duty;
    end else if (level_q > duty_max_level) begin
      duty_d = limit_max_i;
    end else if (level_q < duty_min_level) begin
      duty_d = limit_min_i;
    end else begin
      duty_d = level_q[DutyW-1:0];
    end
  end

  // Clamp the unrounded sum for the output history
  assign history_min = {limit_min_i, {HistoryFracW{1'b0}}};
  assign history_max = {limit_max_i, {HistoryFracW{1'b0}}};

  always_comb begin
    if (held) begin
      history_d = {held_duty, {HistoryFracW{1'b0}}};
    end else if ((floor_q > duty_max_level) ||
                 ((floor_q == duty_max_level) && fraction_nonzero_q)) begin
      history_d = history_max;
    end else if (floor_q < duty_min_level) begin
      history_d = history_min;
    end else begin
      history_d = {floor_q[DutyW-1:0], fraction_q};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_carry_q        <= 1'b0;
      low_q              <= '0;
      product_high_q     <= '0;
      low_valid_q        <= 1'b0;
      level_q            <= '0;
      floor_q            <= '0;
      fraction_q         <= '0;
      fraction_nonzero_q <= 1'b0;
      level_valid_q      <= 1'b0;
      hold_high_q        <= 1'b0;
      hold_low_q         <= 1'b0;
      duty_q             <= '0;
      history_q          <= '0;
      duty_valid_q       <= 1'b0;
      out_q              <= '0;
      out_preload_q      <= 1'b0;
      at_max_q           <= 1'b0;
      limited_q          <= 1'b0;
      used_min_q         <= '0;
      used_max_q         <= '0;
    end else begin
      low_valid_q   <= valid_i;
      level_valid_q <= low_valid_q;
      duty_valid_q  <= level_valid_q;
      out_q.valid   <= duty_valid_q;
      out_preload_q <= duty_valid_q && preloaded_i;
      if (valid_i) begin
        low_carry_q    <= low_sum[SplitW];
        low_q          <= low_sum[SplitW-1:0];
        product_high_q <= product_i[ProductW-1:SplitW];
        hold_high_q    <= (hold_i == CompHoldHigh) && !error_i[ErrorW-1] && (|error_i);
        hold_low_q     <= (hold_i == CompHoldLow) && error_i[ErrorW-1];
      end
      if (low_valid_q) begin
        level_q            <= level_d;
        floor_q            <= floor_d;
        fraction_q         <= low_q[SplitW-1:DropW];
        fraction_nonzero_q <= |low_q;
      end
      if (level_valid_q) begin
        duty_q    <= duty_d;
        history_q  <= history_d;
        at_max_q   <= duty_d == limit_max_i;
        used_min_q <= limit_min_i;
        used_max_q <= limit_max_i;
      end
      if (duty_valid_q) begin
        out_q.duty <= duty_q;
        out_q.tag  <= tag_i;
        limited_q  <= at_max_q;
      end
    end
  end

  // A sample within the margin of a limit leaves the state holding it, upper limit first. A lower
  // limit of 0 is not held, because the sequencer preloads u = 0 into a prebias above the target.
  assign near_max = ({1'b0, duty_q} + MarginW'(CompHoldMargin)) >= {1'b0, used_max_q};
  assign near_min = (used_min_q != '0) &&
      ({1'b0, duty_q} <= ({1'b0, used_min_q} + MarginW'(CompHoldMargin)));

  always_comb begin
    if (near_max) begin
      hold_o = CompHoldHigh;
    end else if (near_min) begin
      hold_o = CompHoldLow;
    end else begin
      hold_o = CompHoldNone;
    end
  end

  assign duty_o          = out_q;
  assign duty_preload_o  = out_preload_q;
  assign control_valid_o = duty_valid_q;
  assign control_o       = duty_q;
  assign limited_o       = limited_q;

  // The history value is held from clock c + 6 until the next sample, so it is valid at the commit
  assign history_o       = HistoryW'(history_q);
  assign history_min_o   = used_min_q;
  assign history_max_o   = used_max_q;

  // Keep the upper limit of each output for the flag check
`ifndef QD_NO_ASSERT
  duty_t out_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_max_q <= '0;
    end else if (duty_valid_q) begin
      out_max_q <= used_max_q;
    end
  end
`endif

  `QD_ASSERT_IMPL(CompLimitedAtMax_A, limited_q, out_q.duty == out_max_q)
  `QD_COVER(CompLimited_C, limited_q && !$past(limited_q))
  `QD_ASSERT_IMPL(CompClamp_A, level_valid_q && (limit_min_i <= limit_max_i),
                  (duty_d >= limit_min_i) && (duty_d <= limit_max_i))
  `QD_ASSERT_IMPL(CompHistoryClamp_A, level_valid_q && (limit_min_i <= limit_max_i),
                  (history_d >= history_min) && (history_d <= history_max))
  `QD_ASSERT_IMPL(CompHistoryNearDuty_A, level_valid_q && (limit_min_i <= limit_max_i),
                  DutyW'(duty_d - history_d[ValueW-1:HistoryFracW]) <= DutyW'(1))
  `QD_ASSERT_IMPL(CompHoldHigh_A, level_valid_q && hold_high_q && (limit_min_i <= limit_max_i),
                  duty_d >= held_duty)
  `QD_ASSERT_IMPL(CompHoldLow_A, level_valid_q && hold_low_q && (limit_min_i <= limit_max_i),
                  duty_d <= held_duty)
  `QD_COVER(CompHoldHigh_C, level_valid_q && hold_high_q && held)
  `QD_COVER(CompHoldLow_C, level_valid_q && hold_low_q && held)
  `QD_ASSERT_KNOWN(CompKnown_A, duty_o)

endmodule
