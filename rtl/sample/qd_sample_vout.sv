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
    input  logic         [ 3:0] stuck_run_i,
    input  ref_t                vref_i,
    input  logic         [ 7:0] stuck_margin_i,
    input  logic         [ 3:0] taint_warn_run_i,
    input  logic                req_i,
    input  tag_t                tag_i,
    input  logic                unaligned_i,
    input  logic                point_drop_i,
    input  logic                own_i,
    input  logic                inv_recent_i,
    input  logic                inv_rise_i,
    input  phase_mask_t         active_i,
    input  logic                duty_valid_i,
    input  logic                duty_preload_i,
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

  logic       busy;
  tag_t       track_tag;
  logic       take;
  logic       lost;
  logic       tainted;
  logic       unaligned_q;

  logic       valid_1q;
  vout_code_t code_1q;
  tag_t       tag_1q;
  logic       tainted_1q;
  logic       missing_1q;
  logic       raw_valid_1q;

  // Track the outstanding request
  qd_sample_track #(
      .TrackTagW(TagW)
  ) u_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .inv_late_i  (inv_late_i),
      .req_i       (req_i),
      .tag_i       (tag_i),
      .own_i       (own_i),
      .inv_recent_i(inv_recent_i),
      .inv_rise_i  (inv_rise_i),
      .data_valid_i(vout_valid_i),
      .busy_o      (busy),
      .tag_o       (track_tag),
      .take_o      (take),
      .lost_o      (lost),
      .tainted_o   (tainted)
  );

  // Keep the grid alignment of the outstanding request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unaligned_q <= 1'b0;
    end else if (req_i) begin
      unaligned_q <= unaligned_i;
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
      tag_1q       <= track_tag;
      tainted_1q   <= take && tainted;
      missing_1q   <= lost;
      raw_valid_1q <= take && !tainted;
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
      .busy_i      (busy),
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
      .unaligned_i     (unaligned_q),
      .missing_i       (missing_1q),
      .duty_valid_i    (duty_valid_i),
      .duty_preload_i  (duty_preload_i),
      .duty_i          (duty_i),
      .rail_run_i      (rail_run_i),
      .stuck_span_i    (stuck_span_i),
      .stuck_run_i     (stuck_run_i),
      .vref_i          (vref_i),
      .stuck_margin_i  (stuck_margin_i),
      .taint_warn_run_i(taint_warn_run_i),
      .stuck_o         (stuck_o),
      .taint_run_o     (taint_run_o)
  );

  `QD_ASSERT(SingleOutstanding_A, req_i |-> !busy)
  `QD_ASSERT(RawUntainted_A, raw_o.valid |-> (valid_1q && !tainted_1q && !missing_1q))
  `QD_ASSERT_KNOWN(RawValidKnown_A, raw_o.valid)

endmodule
