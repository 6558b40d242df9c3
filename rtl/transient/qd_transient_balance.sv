// Charge and volt-second balance

`include "qd_assert.svh"

module qd_transient_balance
  import qd_pkg::*;
#(
    parameter int unsigned VoltSecW = 28,
    parameter int unsigned StepW = 16
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic                    start_i,
    input  logic                    drive_i,
    input  logic                    count_i,
    input  logic                    hold_i,
    input  logic signed [   RefW:0] error_i,
    input  logic        [  DutyW:0] ratio_i,
    input  logic signed [StepW-1:0] step_i,
    output logic                    balanced_o,
    output logic                    settled_o
);

  localparam int unsigned ScaleShift = 4;
  localparam int unsigned FactorW = RefW + 1 - ScaleShift;
  localparam int unsigned ProductW = 2 * FactorW;
  localparam int unsigned RatioShift = DutyW - 1;

  // Keep the peak of the error since the entry
  logic signed [RefW:0] peak_q;
  logic signed [RefW:0] error_q;
  logic                 peak_write;
  logic                 check_q;
  logic signed [RefW:0] recovered_q;
  logic                 recovered_valid_q;

  assign peak_write = valid_i && (start_i || (drive_i && error_i > peak_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_q            <= '0;
      error_q           <= '0;
      check_q           <= 1'b0;
      recovered_q       <= '0;
      recovered_valid_q <= 1'b0;
    end else begin
      if (peak_write) begin
        peak_q <= error_i;
      end
      check_q <= valid_i && (start_i || drive_i);
      if (valid_i) begin
        error_q <= error_i;
      end
      recovered_valid_q <= check_q;
      if (check_q) begin
        recovered_q <= peak_q - error_q;
      end
    end
  end

  // Compare the recovered part with the ratio times the peak
  logic                       product_valid;
  logic signed [ProductW-1:0] product;
  logic signed [ FactorW-1:0] peak_scaled;
  logic signed [ FactorW-1:0] ratio_scaled;
  logic signed [ProductW-1:0] recovered_scaled;
  logic                       balanced_q;

  assign peak_scaled  = FactorW'(peak_q >>> ScaleShift);
  assign ratio_scaled = FactorW'(ratio_i >> 1);

  qd_mul_2s #(
      .AWidth      (FactorW),
      .BWidth      (FactorW),
      .ProductWidth(ProductW)
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (check_q),
      .a_i      (peak_scaled),
      .b_i      (ratio_scaled),
      .valid_o  (product_valid),
      .product_o(product)
  );

  assign recovered_scaled = ProductW'(recovered_q >>> ScaleShift) <<< RatioShift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      balanced_q <= 1'b0;
    end else begin
      balanced_q <= product_valid && drive_i && (recovered_scaled >= product);
    end
  end

  assign balanced_o = balanced_q;

  // Sum the volt-seconds since the newest peak
  logic signed [VoltSecW-1:0] volt_sec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      volt_sec_q <= '0;
    end else if (peak_write || !count_i) begin
      volt_sec_q <= '0;
    end else begin
      volt_sec_q <= volt_sec_q + VoltSecW'(step_i);
    end
  end

  // Keep the lowest error, which turns negative once the current has passed the load
  logic signed [RefW:0] trough_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trough_q <= '0;
    end else if (valid_i && (start_i || ((drive_i || hold_i) && error_i < trough_q))) begin
      trough_q <= error_i;
    end
  end

  // Remove the share of the drive volt-seconds that stands for the excess current
  localparam int unsigned VoltShift = VoltSecW - FactorW + 1;
  localparam int unsigned SpanShift = 5;
  localparam int unsigned SpanW = RefW + 2;

  logic signed [VoltSecW-1:0] drive_volt_sec_q;
  logic signed [   SpanW-1:0] span;
  logic signed [   SpanW-1:0] excess;
  logic signed [ FactorW-1:0] removed_scaled_q;
  logic signed [ FactorW-1:0] span_scaled_q;
  logic signed [ FactorW-1:0] drive_scaled_q;
  logic signed [ FactorW-1:0] excess_scaled_q;
  logic                       removed_product_valid;
  logic signed [ProductW-1:0] removed_product;
  logic                       excess_product_valid;
  logic signed [ProductW-1:0] excess_product;
  logic                       enough_q;
  logic                       hold_q;

  assign span   = SpanW'(peak_q) - SpanW'(trough_q);
  assign excess = (trough_q < 0) ? -SpanW'(trough_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drive_volt_sec_q <= '0;
      removed_scaled_q <= '0;
      span_scaled_q    <= '0;
      drive_scaled_q   <= '0;
      excess_scaled_q  <= '0;
      enough_q         <= 1'b0;
      hold_q           <= 1'b0;
    end else begin
      hold_q <= hold_i;
      if (drive_i) begin
        drive_volt_sec_q <= volt_sec_q;
      end
      removed_scaled_q <= FactorW'((drive_volt_sec_q - volt_sec_q) >>> VoltShift);
      span_scaled_q    <= FactorW'(span >>> SpanShift);
      drive_scaled_q   <= FactorW'(drive_volt_sec_q >>> VoltShift);
      excess_scaled_q  <= FactorW'(excess >>> SpanShift);
      enough_q         <= removed_product_valid && (removed_product >= excess_product);
    end
  end

  qd_mul_2s #(
      .AWidth      (FactorW),
      .BWidth      (FactorW),
      .ProductWidth(ProductW)
  ) u_removed_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (hold_q),
      .a_i      (removed_scaled_q),
      .b_i      (span_scaled_q),
      .valid_o  (removed_product_valid),
      .product_o(removed_product)
  );

  qd_mul_2s #(
      .AWidth      (FactorW),
      .BWidth      (FactorW),
      .ProductWidth(ProductW)
  ) u_excess_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (hold_q),
      .a_i      (drive_scaled_q),
      .b_i      (excess_scaled_q),
      .valid_o  (excess_product_valid),
      .product_o(excess_product)
  );

  assign settled_o = (volt_sec_q <= 0) || (hold_i && enough_q);

  `QD_ASSERT_IMPL(TrnBalanceSpacing_A, valid_i, !check_q && !recovered_valid_q && !product_valid)
  `QD_ASSERT_IMPL(
      TrnVoltSecRange_A, count_i,
      (volt_sec_q < (VoltSecW'(1) <<< (VoltSecW - 2))) && (volt_sec_q > -(VoltSecW'(1) <<< (VoltSecW - 2))))
  `QD_ASSERT(TrnProductsAligned_A, removed_product_valid == excess_product_valid)
  `QD_ASSERT_KNOWN(TrnBalanceKnown_A, {balanced_o, settled_o})

endmodule
