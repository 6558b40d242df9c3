// Two-stage signed multiplier

`include "qd_assert.svh"

module qd_mul_2s #(
    parameter int unsigned AWidth = 24,
    parameter int unsigned BWidth = 18,
    parameter int unsigned ProductWidth = AWidth + BWidth
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic signed [      AWidth-1:0] a_i,
    input  logic signed [      BWidth-1:0] b_i,
    output logic                           valid_o,
    output logic signed [ProductWidth-1:0] product_o
);

  localparam int unsigned BLowWidth = BWidth / 2;
  localparam int unsigned BHighWidth = BWidth - BLowWidth;
  localparam int unsigned LowPartWidth = AWidth + BLowWidth + 1;
  localparam int unsigned HighPartWidth = AWidth + BHighWidth;

  logic signed [ LowPartWidth-1:0] low_part_d;
  logic signed [ LowPartWidth-1:0] low_part_q;
  logic signed [HighPartWidth-1:0] high_part_d;
  logic signed [HighPartWidth-1:0] high_part_q;
  logic signed [ ProductWidth-1:0] product_d;
  logic signed [ ProductWidth-1:0] product_q;
  logic                            stage1_valid_q;
  logic                            stage2_valid_q;

  // Check parameters
  if (ProductWidth != AWidth + BWidth || BWidth < 2) begin : gen_width_error
    $error("qd_mul_2s needs ProductWidth = AWidth + BWidth and BWidth of at least 2");
  end

  // Split b into an unsigned low half and a signed high half
  assign low_part_d  = a_i * $signed({1'b0, b_i[BLowWidth-1:0]});
  assign high_part_d = a_i * $signed(b_i[BWidth-1:BLowWidth]);

  // Add the shifted halves
  assign product_d   = (ProductWidth'(high_part_q) <<< BLowWidth) + ProductWidth'(low_part_q);

  // Stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      low_part_q     <= '0;
      high_part_q    <= '0;
      product_q      <= '0;
    end else begin
      stage1_valid_q <= valid_i;
      stage2_valid_q <= stage1_valid_q;
      if (valid_i) begin
        low_part_q  <= low_part_d;
        high_part_q <= high_part_d;
      end
      if (stage1_valid_q) begin
        product_q <= product_d;
      end
    end
  end

  assign valid_o   = stage2_valid_q;
  assign product_o = product_q;

  // Compare with a plain product
  `QD_ASSERT_IMPL(MulProduct_A, valid_o, product_o == ProductWidth'($past(a_i, 2)
                  ) * ProductWidth'($past(b_i, 2)))
  `QD_ASSERT_IMPL(MulOutKnown_A, valid_o, !$isunknown(product_o))

endmodule
