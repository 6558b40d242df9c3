// Compensator sum, round and clamp

`include "qd_assert.svh"

module qd_comp_out
  import qd_pkg::*;
#(
    parameter int unsigned ProductW = CoefW + ErrorW
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic signed [ProductW-1:0] product_i,
    input  acc_t                       sum_i,
    input  tag_t                       tag_i,
    input  logic                       preloaded_i,
    input  duty_t                      duty_min_i,
    input  duty_t                      duty_max_i,
    output duty_word_t                 duty_o,
    output logic                       duty_preload_o
);

  // Split of the 40-bit sum at the rounding point
  localparam int unsigned ProductShift = RefFracW;
  localparam int unsigned SplitW = CoefFracW;
  localparam int unsigned CarryW = 2;
  localparam int unsigned HighW = AccW - SplitW;
  localparam int unsigned ProductHighW = ProductW - ProductShift - SplitW;
  localparam int unsigned LevelW = HighW + 1;
  localparam logic [SplitW+CarryW-1:0] RoundHalf = (SplitW + CarryW)'(1) << (SplitW - 1);

  logic        [SplitW+CarryW-1:0] low_sum;
  logic        [       CarryW-1:0] carry_q;
  logic signed [ ProductHighW-1:0] product_high_q;
  logic                            low_valid_q;
  logic signed [       LevelW-1:0] level_d;
  logic signed [       LevelW-1:0] level_q;
  logic                            level_valid_q;
  logic signed [       LevelW-1:0] duty_min_level;
  logic signed [       LevelW-1:0] duty_max_level;
  duty_t                           duty_d;
  duty_t                           duty_q;
  logic                            duty_valid_q;
  duty_word_t                      out_q;
  logic                            out_preload_q;

  // Add the low half with the rounding constant
  assign low_sum = {{CarryW{1'b0}}, sum_i[SplitW-1:0]} +
                   {{CarryW{1'b0}}, product_i[ProductShift+SplitW-1:ProductShift]} + RoundHalf;

  // Add the high halves and the low carry
  assign level_d = LevelW'($signed(
      sum_i[AccW-1:SplitW]
  )) + LevelW'(product_high_q) + $signed(
      {{(LevelW - CarryW) {1'b0}}, carry_q}
  );

  // Clamp to the duty limits, upper limit first
  assign duty_min_level = $signed({{(LevelW - DutyW) {1'b0}}, duty_min_i});
  assign duty_max_level = $signed({{(LevelW - DutyW) {1'b0}}, duty_max_i});

  always_comb begin
    if (level_q > duty_max_level) begin
      duty_d = duty_max_i;
    end else if (level_q < duty_min_level) begin
      duty_d = duty_min_i;
    end else begin
      duty_d = level_q[DutyW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q        <= '0;
      product_high_q <= '0;
      low_valid_q    <= 1'b0;
      level_q        <= '0;
      level_valid_q  <= 1'b0;
      duty_q         <= '0;
      duty_valid_q   <= 1'b0;
      out_q          <= '0;
      out_preload_q  <= 1'b0;
    end else begin
      low_valid_q   <= valid_i;
      level_valid_q <= low_valid_q;
      duty_valid_q  <= level_valid_q;
      out_q.valid   <= duty_valid_q;
      out_preload_q <= duty_valid_q && preloaded_i;
      if (valid_i) begin
        carry_q        <= low_sum[SplitW+CarryW-1:SplitW];
        product_high_q <= product_i[ProductW-1:ProductShift+SplitW];
      end
      if (low_valid_q) begin
        level_q <= level_d;
      end
      if (level_valid_q) begin
        duty_q <= duty_d;
      end
      if (duty_valid_q) begin
        out_q.duty <= duty_q;
        out_q.tag  <= tag_i;
      end
    end
  end

  assign duty_o         = out_q;
  assign duty_preload_o = out_preload_q;

  // Only the carry of the low half is kept
  logic unused_low_bits;
  assign unused_low_bits = ^{product_i[ProductShift-1:0], low_sum[SplitW-1:0]};

  `QD_ASSERT_IMPL(CompClamp_A, level_valid_q && (duty_min_i <= duty_max_i),
                  (duty_d >= duty_min_i) && (duty_d <= duty_max_i))
  `QD_ASSERT_IMPL(CompCarryRange_A, low_valid_q, carry_q <= CarryW'(2))
  `QD_ASSERT_KNOWN(CompKnown_A, duty_o)

endmodule
