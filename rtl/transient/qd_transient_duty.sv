// Duty reference and handback duty

`include "qd_assert.svh"

module qd_transient_duty
  import qd_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    collect_i,
    input  logic                    clear_i,
    input  logic                    duty_valid_i,
    input  duty_t                   duty_i,
    input  logic signed [DutyW-1:0] term_i,
    input  aux_code_t               vin_i,
    input  logic                    vin_valid_i,
    input  logic        [DutyW-1:0] recip_i,
    input  logic                    recip_valid_i,
    input  duty_t                   fallback_i,
    output duty_t                   duty_o,
    output duty_t                   handback_o
);

  localparam int unsigned BlockShift = 4;
  localparam int unsigned SumW = DutyW + BlockShift;

  logic        [      SumW-1:0] sum_q;
  logic        [BlockShift-1:0] count_q;
  duty_t                        newest_q;
  duty_t                        older_q;
  logic signed [     DutyW-1:0] newest_term_q;
  logic signed [     DutyW-1:0] older_term_q;
  aux_code_t                    block_vin_q;
  logic                         block_vin_valid_q;
  aux_code_t                    newest_vin_q;
  aux_code_t                    older_vin_q;
  logic                         newest_vin_valid_q;
  logic                         older_vin_valid_q;
  logic        [           1:0] blocks_q;
  logic        [      SumW-1:0] sum_next;
  logic                         ready;

  assign sum_next = (count_q == '0) ? SumW'(duty_i) : sum_q + SumW'(duty_i);

  // Average blocks of 16 words and keep the two newest, each with its load term and the Vin
  // code of its first word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q              <= '0;
      count_q            <= '0;
      newest_q           <= '0;
      older_q            <= '0;
      newest_term_q      <= '0;
      older_term_q       <= '0;
      block_vin_q        <= '0;
      block_vin_valid_q  <= 1'b0;
      newest_vin_q       <= '0;
      older_vin_q        <= '0;
      newest_vin_valid_q <= 1'b0;
      older_vin_valid_q  <= 1'b0;
      blocks_q           <= '0;
    end else if (clear_i) begin
      count_q  <= '0;
      blocks_q <= '0;
    end else if (!collect_i) begin
      count_q <= '0;
    end else if (duty_valid_i) begin
      sum_q   <= sum_next;
      count_q <= count_q + BlockShift'(1);
      if (count_q == '0) begin
        block_vin_q       <= vin_i;
        block_vin_valid_q <= vin_valid_i;
      end
      if (count_q == '1) begin
        newest_q           <= duty_t'(sum_next >> BlockShift);
        older_q            <= newest_q;
        newest_term_q      <= term_i;
        older_term_q       <= newest_term_q;
        newest_vin_q       <= block_vin_q;
        older_vin_q        <= newest_vin_q;
        newest_vin_valid_q <= block_vin_valid_q;
        older_vin_valid_q  <= newest_vin_valid_q;
        if (blocks_q != 2'd2) begin
          blocks_q <= blocks_q + 2'd1;
        end
      end
    end
  end

  // Use the older block, which ends at least 16 words before an entry
  assign ready  = blocks_q == 2'd2;
  assign duty_o = ready ? older_q : fallback_i;

  // Scale the input-voltage part of the reference to the present Vin
  localparam int unsigned RatioW = AuxCodeW + DutyW;
  localparam int unsigned ScaleShift = 14;
  localparam int unsigned RatioShift = AuxCodeW;
  localparam int unsigned ScaleW = DutyW + 1;
  localparam int unsigned BaseW = DutyW + 2;
  localparam int unsigned ScaledW = BaseW + ScaleW;
  localparam int unsigned HandbackW = BaseW + 2;

  logic        [   RatioW-1:0] ratio_q;
  logic                        scale_valid_q;
  logic signed [    BaseW-1:0] base_q;
  logic        [   ScaleW-1:0] scale;
  logic signed [  ScaledW-1:0] scaled_product;
  logic signed [HandbackW-1:0] scaled_q;
  logic                        scaled_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_q       <= '0;
      scale_valid_q <= 1'b0;
      base_q        <= '0;
    end else begin
      ratio_q       <= RatioW'(older_vin_q) * RatioW'(recip_i);
      scale_valid_q <= older_vin_valid_q && recip_valid_i;
      base_q        <= $signed({2'b00, older_q}) - BaseW'(older_term_q);
    end
  end

  // Keep the reference unscaled until Vin has been seen at both ends
  assign scale = scale_valid_q ?
      ScaleW'((ratio_q + RatioW'(2 ** (RatioShift - 1))) >> RatioShift) :
      ScaleW'(2 ** ScaleShift);

  qd_mul_2s #(
      .AWidth      (BaseW),
      .BWidth      (ScaleW),
      .ProductWidth(ScaledW)
  ) u_scale_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (1'b1),
      .a_i      (base_q),
      .b_i      ($signed(scale)),
      .valid_o  (scaled_valid),
      .product_o(scaled_product)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_q <= '0;
    end else if (scaled_valid) begin
      scaled_q <= HandbackW'((scaled_product + ScaledW'(2 ** (ScaleShift - 1))) >>> ScaleShift);
    end
  end

  // Add the present load term and limit to a duty word
  logic signed [HandbackW-1:0] handback_sum;

  assign handback_sum = scaled_q + HandbackW'(term_i);

  always_comb begin
    if (!ready) begin
      handback_o = fallback_i;
    end else if (handback_sum < 0) begin
      handback_o = '0;
    end else if (handback_sum > $signed(HandbackW'(2 ** DutyW - 1))) begin
      handback_o = '1;
    end else begin
      handback_o = duty_t'(handback_sum);
    end
  end

  `QD_ASSERT(TrnDutyBlocks_A, blocks_q <= 2'd2)
  `QD_ASSERT_KNOWN(TrnDutyKnown_A, {duty_o, ready, handback_o})

endmodule
