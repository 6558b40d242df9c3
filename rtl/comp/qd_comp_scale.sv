// Compensator duty word

`include "qd_assert.svh"

module qd_comp_scale
  import qd_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       valid_i,
    input  duty_t      control_i,
    input  tag_t       tag_i,
    input  logic       pin_i,
    input  duty_t      pin_duty_i,
    input  vin_ratio_t ratio_i,
    input  duty_t      duty_min_i,
    input  duty_t      duty_max_i,
    output duty_word_t duty_o
);

  localparam int unsigned ProductW = (DutyW + 1) + (VinRatioW + 1);
  localparam int unsigned WordW = ProductW - VinRatioFracW;
  localparam logic [ProductW-1:0] RoundHalf = ProductW'(1) << (VinRatioFracW - 1);

  duty_t                      operand;
  logic                       product_valid;
  logic signed [ProductW-1:0] product;
  logic        [   WordW-1:0] word_q;
  logic                       word_valid_q;
  tag_t                       tag_q;
  duty_t                      duty_d;
  duty_word_t                 out_q;

  // Take the pinned value in place of u
  assign operand = pin_i ? pin_duty_i : control_i;

  qd_mul_2s #(
      .AWidth(DutyW + 1),
      .BWidth(VinRatioW + 1)
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_i),
      .a_i      ($signed({1'b0, operand})),
      .b_i      ($signed({1'b0, ratio_i})),
      .valid_o  (product_valid),
      .product_o(product)
  );

  // Round to a duty LSB
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q       <= '0;
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= product_valid;
      if (product_valid) begin
        word_q <= WordW'((product + $signed(RoundHalf)) >>> VinRatioFracW);
      end
    end
  end

  // Clamp to the duty limits, upper limit first
  always_comb begin
    if (word_q > WordW'(duty_max_i)) begin
      duty_d = duty_max_i;
    end else if (word_q < WordW'(duty_min_i)) begin
      duty_d = duty_min_i;
    end else begin
      duty_d = duty_t'(word_q);
    end
  end

  // Keep the tag, the next word is at least 32 clocks away
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
      out_q <= '0;
    end else begin
      if (valid_i) tag_q <= tag_i;
      out_q.valid <= word_valid_q;
      if (word_valid_q) begin
        out_q.duty <= duty_d;
        out_q.tag  <= tag_q;
      end
    end
  end

  assign duty_o = out_q;

  `QD_ASSERT_IMPL(CompScaledClamp_A, word_valid_q && (duty_min_i <= duty_max_i),
                  (duty_d >= duty_min_i) && (duty_d <= duty_max_i))
  `QD_ASSERT(CompScaledFlight_A, valid_i |-> ##4 duty_o.valid)
  `QD_ASSERT_KNOWN(CompScaledKnown_A, duty_o)

endmodule
