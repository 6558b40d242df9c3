// Transient error and handback error

`include "qd_assert.svh"

module qd_transient_error
  import qd_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 sample_valid_i,
    input  vout_code_t           sample_code_i,
    input  ref_t                 vref_i,
    input  error_t               enter_thr_i,
    input  error_t               exit_thr_i,
    output logic                 valid_o,
    output logic                 under_o,
    output logic                 over_o,
    output logic                 inside_o,
    output logic signed [RefW:0] under_error_o,
    output logic signed [RefW:0] over_error_o,
    output error_t               handback_error_o
);

  localparam int unsigned WindowLen = GridPoints;
  localparam int unsigned WindowW = VoutCodeW + 4;
  localparam int unsigned ScaledW = RefW + 5;

  // Subtract the sample from the reference
  logic                   err_valid_q;
  logic signed [  RefW:0] err_q;
  logic signed [RefW+1:0] enter_sum;
  logic signed [RefW+1:0] exit_sum;
  logic                   flags_valid_q;
  logic                   under_q;
  logic                   over_q;
  logic                   inside_q;
  logic signed [  RefW:0] under_error_q;
  logic signed [  RefW:0] over_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q       <= '0;
    end else begin
      err_valid_q <= sample_valid_i;
      if (sample_valid_i) begin
        err_q <= $signed({1'b0, vref_i}) - $signed({1'b0, sample_code_i, {RefFracW{1'b0}}});
      end
    end
  end

  // Compare against the thresholds in both directions
  assign enter_sum = (RefW + 2)'(err_q) + (RefW + 2)'(enter_thr_i);
  assign exit_sum  = (RefW + 2)'(err_q) + (RefW + 2)'(exit_thr_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_valid_q <= 1'b0;
      under_q       <= 1'b0;
      over_q        <= 1'b0;
      inside_q      <= 1'b0;
      under_error_q <= '0;
      over_error_q  <= '0;
    end else begin
      flags_valid_q <= err_valid_q;
      if (err_valid_q) begin
        under_q       <= err_q >= (RefW + 1)'(enter_thr_i);
        over_q        <= enter_sum <= 0;
        inside_q      <= (err_q <= (RefW + 1)'(exit_thr_i)) && (exit_sum >= 0);
        under_error_q <= err_q;
        over_error_q  <= -err_q;
      end
    end
  end

  assign valid_o       = flags_valid_q;
  assign under_o       = under_q;
  assign over_o        = over_q;
  assign inside_o      = inside_q;
  assign under_error_o = under_error_q;
  assign over_error_o  = over_error_q;

  // Keep one master period of codes, filled by the first sample as in qd_comp
  vout_code_t  [WindowLen-1:0] window_q;
  logic        [  WindowW-1:0] window_sum_q;
  logic                        window_full_q;
  logic        [  WindowW-1:0] predicted_sum_q;
  logic        [  ScaledW-1:0] ref_scaled_q;
  ref_t                        ref_sample_q;
  logic signed [    ScaledW:0] scaled_diff_q;
  error_t                      handback_error_q;
  logic        [          2:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q      <= '0;
      window_sum_q  <= '0;
      window_full_q <= 1'b0;
      ref_sample_q  <= '0;
    end else if (sample_valid_i) begin
      ref_sample_q  <= vref_i;
      window_full_q <= 1'b1;
      if (!window_full_q) begin
        window_q     <= {WindowLen{sample_code_i}};
        window_sum_q <= (WindowW'(sample_code_i) << 3) + (WindowW'(sample_code_i) << 2);
      end else begin
        window_q     <= {window_q[WindowLen-2:0], sample_code_i};
        window_sum_q <= window_sum_q + WindowW'(sample_code_i) - WindowW'(window_q[WindowLen-1]);
      end
    end
  end

  // Predict the next window with the newest code repeated
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q          <= '0;
      predicted_sum_q  <= '0;
      ref_scaled_q     <= '0;
      scaled_diff_q    <= '0;
      handback_error_q <= '0;
    end else begin
      stage_q <= {stage_q[1:0], sample_valid_i};
      if (stage_q[0]) begin
        predicted_sum_q <= window_sum_q + WindowW'(window_q[0]) - WindowW'(window_q[WindowLen-1]);
        ref_scaled_q    <= (ScaledW'(ref_sample_q) << 3) + (ScaledW'(ref_sample_q) << 2);
      end
      if (stage_q[1]) begin
        scaled_diff_q <= $signed({1'b0, ref_scaled_q}) -
            $signed({1'b0, ScaledW'(predicted_sum_q) << RefFracW});
      end
      if (stage_q[2]) begin
        handback_error_q <= saturate(scaled_diff_q >>> 3);
      end
    end
  end

  assign handback_error_o = handback_error_q;

  // Limit to the compensator error range
  localparam logic signed [ScaledW:0] ErrorMax = (ScaledW + 1)'(2 ** (ErrorW - 1) - 1);
  localparam logic signed [ScaledW:0] ErrorMin = -ErrorMax - 1;

  function automatic error_t saturate(input logic signed [ScaledW:0] value);
    if (value > ErrorMax) return error_t'(ErrorMax);
    if (value < ErrorMin) return error_t'(ErrorMin);
    return error_t'(value);
  endfunction

  `QD_ASSERT_IMPL(TrnErrorExclusive_A, valid_o, !(under_o && over_o) || $past(enter_thr_i) <= 0)
  `QD_ASSERT_KNOWN(TrnErrorKnown_A, {valid_o, handback_error_o})

endmodule
