// Compensator error window

`include "qd_assert.svh"

module qd_comp_window
  import qd_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  ref_t       vref_i,
    input  logic       accept_i,
    input  vout_code_t code_i,
    output error_t     error_o
);

  // One master period of grid samples, the newest one plus the stored ones
  localparam int unsigned WindowDepth = GridPoints;
  localparam int unsigned StoredDepth = WindowDepth - 1;
  localparam int unsigned TotalW = VoutCodeW + $clog2(WindowDepth);
  localparam int unsigned DeltaW = VoutCodeW + 1;

  // The error (12 * vref - 256 * sum) / 8 is formed as 3/2 * vref - 32 * sum
  localparam int unsigned ScaledW = RefW + 2;
  localparam int unsigned CodeShift = RefFracW - 3;
  localparam logic signed [ScaledW-1:0] DeadBandScaled = ScaledW'(CompDeadBand);

  // The first sample after reset counts 12 times, as 256 + 128 times its code
  localparam int unsigned FillHighShift = RefFracW;
  localparam int unsigned FillLowShift = RefFracW - 1;
  localparam int unsigned FillTotalCopies = StoredDepth - 1;

  vout_code_t code_q[StoredDepth];
  logic filled_q;
  logic [TotalW-1:0] total_q;
  logic signed [DeltaW-1:0] delta_q;
  logic total_pending_q;
  logic signed [ScaledW-1:0] base_q;

  logic signed [ScaledW-1:0] ref_whole;
  logic signed [ScaledW-1:0] ref_half;
  logic signed [ScaledW-1:0] total_scaled;
  logic [ScaledW-1:0] code_window;
  logic [ScaledW-1:0] code_fill_high;
  logic [ScaledW-1:0] code_fill_low;
  logic [ScaledW-1:0] code_high;
  logic [ScaledW-1:0] code_low;
  logic signed [ScaledW-1:0] scaled_above;
  logic signed [ScaledW-1:0] scaled_below;
  logic signed [ScaledW-1:0] banded;

  // Shift in every accepted code, also while the filter is frozen
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < StoredDepth; i++) begin
        code_q[i] <= '0;
      end
      filled_q        <= 1'b0;
      total_q         <= '0;
      delta_q         <= '0;
      total_pending_q <= 1'b0;
    end else begin
      total_pending_q <= accept_i;
      if (accept_i) begin
        filled_q <= 1'b1;
        for (int i = StoredDepth - 1; i > 0; i--) begin
          code_q[i] <= filled_q ? code_q[i-1] : code_i;
        end
        code_q[0] <= code_i;
      end

      // Fill ten copies now and the eleventh through the delta
      if (accept_i && filled_q) begin
        delta_q <= $signed({1'b0, code_i}) - $signed({1'b0, code_q[StoredDepth-1]});
      end else if (accept_i) begin
        delta_q <= $signed({1'b0, code_i});
        total_q <= TotalW'(code_i) * TotalW'(FillTotalCopies);
      end else if (total_pending_q) begin
        total_q <= total_q + TotalW'(delta_q);
      end
    end
  end

  // Refresh the code-independent part in every clock
  assign ref_whole = $signed(ScaledW'(vref_i));
  assign ref_half = $signed(ScaledW'(vref_i[RefW-1:1]));
  assign total_scaled = $signed(ScaledW'({total_q, {CodeShift{1'b0}}}));

  // This register is loaded in reset too, so that a sample in the first clock after reset sees
  // the reference of the clock before. It holds no state of its own.
  always_ff @(posedge clk_i) begin
    base_q <= ref_whole + ref_half - total_scaled;
  end

  // Subtract the new code, twelve times for the first sample
  assign code_window = ScaledW'({code_i, {CodeShift{1'b0}}});
  assign code_fill_high = ScaledW'({code_i, {FillHighShift{1'b0}}});
  assign code_fill_low = ScaledW'({code_i, {FillLowShift{1'b0}}});
  assign code_high = filled_q ? code_window : code_fill_high;
  assign code_low = filled_q ? '0 : code_fill_low;

  // Form the error minus and plus the dead band side by side. Each sum is one compressor level
  // and one carry chain, so the band adds no adder to the accept clock.
  assign scaled_above = base_q - $signed(code_high) - $signed(code_low) - DeadBandScaled;
  assign scaled_below = base_q - $signed(code_high) - $signed(code_low) + DeadBandScaled;

  // Keep only the part of the error outside the dead band
  always_comb begin
    if (!scaled_above[ScaledW-1] && (scaled_above != '0)) begin
      banded = scaled_above;
    end else if (scaled_below[ScaledW-1]) begin
      banded = scaled_below;
    end else begin
      banded = '0;
    end
  end

  assign error_o = error_t'(sat_signed(sat_value_t'(banded), ErrorW));

  // Sum of the stored codes for the check
  function automatic logic [TotalW-1:0] stored_sum(vout_code_t codes[StoredDepth]);
    logic [TotalW-1:0] sum;
    sum = '0;
    for (int i = 0; i < StoredDepth; i++) begin
      sum = sum + TotalW'(codes[i]);
    end
    return sum;
  endfunction

  `QD_ASSERT_IMPL(CompWindowSum_A, !total_pending_q, total_q == stored_sum(code_q))
  `QD_ASSERT_IMPL(CompWindowSettled_A, accept_i, !total_pending_q && !$past(total_pending_q))
  `QD_ASSERT_IMPL(CompWindowEmpty_A, !filled_q, total_q == '0)
  `QD_COVER(CompWindowFill_C, accept_i && !filled_q)

endmodule
