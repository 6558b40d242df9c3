// Vout conversion path

`include "qd_assert.svh"

module qd_sample_vout
  import qd_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic         [ 7:0] inv_late_i,
    input  vout_code_t          slew_limit_i,
    input  logic         [ 3:0] escape_run_i,
    input  logic         [ 7:0] rail_run_i,
    input  logic         [11:0] stuck_span_i,
    input  ref_t                vref_i,
    input  logic         [ 7:0] stuck_margin_i,
    input  logic         [ 3:0] taint_warn_run_i,
    input  logic                req_i,
    input  tag_t                tag_i,
    input  logic                point_drop_i,
    input  logic                own_i,
    input  logic                inv_recent_i,
    input  logic                inv_rise_i,
    input  phase_mask_t         active_i,
    input  logic                duty_valid_i,
    input  duty_t               duty_i,
    input  vout_code_t          vout_data_i,
    input  logic                vout_valid_i,
    output vout_sample_t        sample_o,
    output vout_sample_t        raw_o,
    output logic                reject_o,
    output logic                taint_o,
    output logic                missing_o,
    output logic                stuck_o,
    output logic                taint_run_o
);

  localparam int unsigned AgeW = 6;
  localparam logic [AgeW-1:0] AgeMissing = AgeW'(AdcLatencyMax + 1);

  logic                  wait_q;
  logic       [AgeW-1:0] age_q;
  tag_t                  tag_q;
  logic                  taint_q;
  logic                  late_hit;
  logic                  take;
  logic                  lost;

  logic                  valid_1q;
  vout_code_t            code_1q;
  tag_t                  tag_1q;
  logic                  tainted_1q;
  logic                  missing_1q;
  logic                  raw_valid_1q;

  // Wait for the valid of the outstanding request
  assign late_hit = inv_rise_i && ({2'b00, age_q} <= inv_late_i);
  assign take     = wait_q && vout_valid_i && (age_q <= AgeW'(AdcLatencyMax));
  assign lost     = wait_q && (age_q == AgeMissing);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q  <= 1'b0;
      age_q   <= '0;
      tag_q   <= '0;
      taint_q <= 1'b0;
    end else begin
      if (req_i) begin
        wait_q  <= 1'b1;
        age_q   <= AgeW'(1);
        tag_q   <= tag_i;
        taint_q <= own_i || inv_recent_i;
      end else if (take || lost) begin
        wait_q <= 1'b0;
      end else if (wait_q) begin
        age_q   <= age_q + AgeW'(1);
        taint_q <= taint_q || late_hit;
      end
    end
  end

  // Register the sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_1q     <= 1'b0;
      code_1q      <= '0;
      tag_1q       <= '0;
      tainted_1q   <= 1'b0;
      missing_1q   <= 1'b0;
      raw_valid_1q <= 1'b0;
    end else begin
      valid_1q     <= take || lost;
      code_1q      <= take ? vout_data_i : '0;
      tag_1q       <= tag_q;
      tainted_1q   <= take && (taint_q || late_hit);
      missing_1q   <= lost;
      raw_valid_1q <= take && !(taint_q || late_hit);
    end
  end

  // Feed protection straight from the input register
  assign raw_o = '{
          valid: raw_valid_1q,
          code: code_1q,
          tag: tag_1q,
          substituted: 1'b0,
          missing: 1'b0
      };

  qd_sample_vfilter u_filter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (valid_1q),
      .code_i      (code_1q),
      .tag_i       (tag_1q),
      .tainted_i   (tainted_1q),
      .missing_i   (missing_1q),
      .active_i    (active_i),
      .point_drop_i(point_drop_i),
      .busy_i      (wait_q),
      .slew_limit_i(slew_limit_i),
      .escape_run_i(escape_run_i),
      .sample_o    (sample_o),
      .reject_o    (reject_o),
      .taint_o     (taint_o),
      .missing_o   (missing_o)
  );

  qd_sample_vcheck u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (valid_1q),
      .code_i          (code_1q),
      .tainted_i       (tainted_1q),
      .missing_i       (missing_1q),
      .duty_valid_i    (duty_valid_i),
      .duty_i          (duty_i),
      .rail_run_i      (rail_run_i),
      .stuck_span_i    (stuck_span_i),
      .vref_i          (vref_i),
      .stuck_margin_i  (stuck_margin_i),
      .taint_warn_run_i(taint_warn_run_i),
      .stuck_o         (stuck_o),
      .taint_run_o     (taint_run_o)
  );

  `QD_ASSERT(SingleOutstanding_A, req_i |-> !wait_q)
  `QD_ASSERT(RawUntainted_A, raw_o.valid |-> (valid_1q && !tainted_1q && !missing_1q))
  `QD_ASSERT_KNOWN(RawValidKnown_A, raw_o.valid)

endmodule
