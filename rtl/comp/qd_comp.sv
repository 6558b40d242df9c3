// Voltage compensator

`include "qd_assert.svh"

module qd_comp
  import qd_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  cfg_comp_t    cfg_i,
    input  ref_t         vref_i,
    input  logic         follow_i,
    input  duty_t        duty_min_i,
    input  duty_t        duty_max_i,
    input  aux_code_t    vin_low_i,
    input  vout_sample_t sample_i,
    input  aux_sample_t  aux_i,
    input  logic         vin_hold_i,
    input  preload_t     preload_i,
    input  logic         hold_swap_i,
    input  logic         freeze_i,
    input  logic         pin_i,
    input  duty_t        pin_duty_i,
    output duty_word_t   duty_o,
    output logic         duty_preload_o,
    output duty_word_t   scaled_duty_o,
    output logic         input_limited_o,
    output vin_gain_t    vin_gain_o,
    output logic         bank_o
);

  localparam int unsigned MinSampleSpacing = 32;
  localparam int unsigned GapW = $clog2(MinSampleSpacing + 1);
  localparam int unsigned ProductW = CoefW + ErrorW;
  localparam int unsigned FlightW = ControlLatency;
  localparam int unsigned HistoryFracW = 16;
  localparam int unsigned HistoryW = ErrorW + HistoryFracW;
  localparam int unsigned FollowW = 32;

  logic        [    GapW-1:0] gap_q;
  logic                       accept;
  error_t                     error_d;
  error_t                     error_q;
  tag_t                       tag_q;
  logic                       preloaded_q;
  logic        [ FlightW-1:0] flight_q;
  logic                       in_flight;

  logic                       operand_valid_q;
  coef_t                      operand_coef_q;
  error_t                     operand_data_q;
  logic                       product_valid;
  logic signed [ProductW-1:0] product;

  coef_t                      b0;
  logic                       run_issue;
  coef_t                      run_coef;
  error_t                     run_data;
  acc_t                       sum;
  logic                       sum_write;
  logic                       run_preloaded;
  logic                       run_busy;
  logic signed [HistoryW-1:0] history;
  duty_t                      history_min;
  duty_t                      history_max;
  comp_hold_e                 hold;
  duty_t                      hold_duty;
  comp_hold_e                 commit_hold;
  logic signed [ FollowW-1:0] follow_step;

  vin_ratio_t                 ratio;
  duty_t                      limit_min;
  duty_t                      limit_max;
  logic                       control_valid;
  duty_t                      control;

  // Accept a sample at most once per spacing window
  assign accept = sample_i.valid && (gap_q == GapW'(MinSampleSpacing));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= GapW'(MinSampleSpacing);
    end else if (accept) begin
      gap_q <= GapW'(1);
    end else if (gap_q != GapW'(MinSampleSpacing)) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  // Form the error from the window of the newest codes
  qd_comp_window u_window (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .vref_i  (vref_i),
      .accept_i(accept),
      .code_i  (sample_i.code),
      .error_o (error_d)
  );

  // Keep the sample context while it is in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q     <= '0;
      tag_q       <= '0;
      preloaded_q <= 1'b0;
      flight_q    <= '0;
    end else begin
      flight_q <= {flight_q[FlightW-2:0], accept};
      if (accept) begin
        error_q     <= error_d;
        tag_q       <= sample_i.tag;
        preloaded_q <= run_preloaded;
      end
    end
  end

  assign in_flight = accept || (|flight_q);

  // Load the shared multiplier, the sample first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_valid_q <= 1'b0;
      operand_coef_q  <= '0;
      operand_data_q  <= '0;
    end else begin
      operand_valid_q <= accept || run_issue;
      if (accept) begin
        operand_coef_q <= b0;
        operand_data_q <= error_d;
      end else if (run_issue) begin
        operand_coef_q <= run_coef;
        operand_data_q <= run_data;
      end
    end
  end

  qd_mul_2s #(
      .AWidth(CoefW),
      .BWidth(ErrorW)
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (operand_valid_q),
      .a_i      (operand_coef_q),
      .b_i      (operand_data_q),
      .valid_o  (product_valid),
      .product_o(product)
  );

  // Follow the input voltage
  qd_comp_vin u_vin (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .aux_i      (aux_i),
      .hold_i     (vin_hold_i),
      .jump_i     (cfg_i.vin_jump),
      .low_i      (vin_low_i),
      .duty_min_i (duty_min_i),
      .duty_max_i (duty_max_i),
      .ratio_o    (ratio),
      .gain_o     (vin_gain_o),
      .limit_min_o(limit_min),
      .limit_max_o(limit_max)
  );

  qd_comp_out #(
      .ProductW    (ProductW),
      .HistoryFracW(HistoryFracW),
      .HistoryW    (HistoryW)
  ) u_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (flight_q[2]),
      .product_i      (product),
      .sum_i          (sum),
      .tag_i          (tag_q),
      .error_i        (error_q),
      .preloaded_i    (preloaded_q),
      .hold_i         (hold),
      .hold_duty_i    (hold_duty),
      .limit_min_i    (limit_min),
      .limit_max_i    (limit_max),
      .duty_o         (duty_o),
      .duty_preload_o (duty_preload_o),
      .control_valid_o(control_valid),
      .control_o      (control),
      .limited_o      (input_limited_o),
      .hold_o         (commit_hold),
      .history_o      (history),
      .history_min_o  (history_min),
      .history_max_o  (history_max)
  );

  // Scale u to the present input
  qd_comp_scale u_scale (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (control_valid),
      .control_i (control),
      .tag_i     (tag_q),
      .pin_i     (pin_i),
      .pin_duty_i(pin_duty_i),
      .ratio_i   (ratio),
      .duty_min_i(duty_min_i),
      .duty_max_i(duty_max_i),
      .duty_o    (scaled_duty_o)
  );

  // Carry reference moves into u
  qd_comp_follow #(
      .StepW(FollowW)
  ) u_follow (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .vref_i  (vref_i),
      .follow_i(follow_i),
      .accept_i(accept),
      .commit_i(duty_o.valid),
      .step_o  (follow_step)
  );

  qd_comp_run #(
      .ProductW    (ProductW),
      .HistoryFracW(HistoryFracW),
      .HistoryW    (HistoryW),
      .FollowW     (FollowW)
  ) u_run (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .preload_i       (preload_i),
      .hold_swap_i     (hold_swap_i),
      .freeze_i        (freeze_i),
      .accept_i        (accept),
      .in_flight_i     (in_flight),
      .commit_i        (duty_o.valid),
      .commit_duty_i   (duty_o.duty),
      .commit_error_i  (error_q),
      .commit_history_i(history),
      .commit_min_i    (history_min),
      .commit_max_i    (history_max),
      .commit_hold_i   (commit_hold),
      .follow_step_i   (follow_step),
      .product_i       (product),
      .b0_o            (b0),
      .issue_o         (run_issue),
      .issue_coef_o    (run_coef),
      .issue_data_o    (run_data),
      .sum_o           (sum),
      .sum_write_o     (sum_write),
      .bank_o          (bank_o),
      .hold_o          (hold),
      .hold_duty_o     (hold_duty),
      .preloaded_o     (run_preloaded),
      .busy_o          (run_busy)
  );

  // Substitution flags do not change the filter
  logic unused_sample_flags;
  assign unused_sample_flags = sample_i.substituted ^ sample_i.missing;

  `QD_ASSERT(CompControlLatency_A, accept |-> ##ControlLatency duty_o.valid)
  `QD_ASSERT(CompValidSource_A, duty_o.valid |-> $past(accept, ControlLatency))
  `QD_ASSERT(CompLatency_A, accept |-> ##CompLatency scaled_duty_o.valid)
  `QD_ASSERT(CompScaledSource_A,
             scaled_duty_o.valid |-> ($past(duty_o.valid, CompLatency - ControlLatency)
             && (scaled_duty_o.tag == $past(duty_o.tag, CompLatency - ControlLatency))))
  `QD_ASSERT(CompSpacing_A, sample_i.valid |-> accept)
  `QD_ASSERT(CompMulShare_A, !(accept && run_issue))
  `QD_ASSERT(CompRunQuiet_A, !(run_busy && (|flight_q)))
  `QD_ASSERT(CompSumStable_A, !(sum_write && (|flight_q)))
  `QD_ASSERT_IMPL(CompProductSource_A, flight_q[2], product_valid)
  `QD_ASSERT_KNOWN(CompSampleKnown_A, sample_i.valid)

endmodule
