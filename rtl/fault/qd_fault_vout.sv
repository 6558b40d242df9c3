// Output voltage faults

`include "qd_assert.svh"

module qd_fault_vout
  import qd_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  cfg_fault_t   cfg_i,
    input  vout_sample_t vout_raw_i,
    input  seq_ctrl_t    seq_i,
    output logic         ov_cond_o,
    output logic         uv_cond_o,
    output logic         armed_o,
    output vout_code_t   vout_last_o
);

  localparam int unsigned RunW = 4;
  localparam logic [RunW-1:0] RunMax = '1;

  logic                  valid_q;
  logic                  above_q;
  logic                  below_q;
  logic                  regulate;
  logic                  armed_q;
  logic       [RunW-1:0] ov_run_q;
  logic       [RunW-1:0] uv_run_q;
  logic       [RunW-1:0] ov_len;
  logic       [RunW-1:0] uv_len;
  vout_code_t            last_q;

  assign regulate = (seq_i.state == SeqRegulate);

  // Compare each raw sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      above_q <= 1'b0;
      below_q <= 1'b0;
      last_q  <= '0;
    end else begin
      valid_q <= vout_raw_i.valid;
      if (vout_raw_i.valid) begin
        above_q <= (vout_raw_i.code > cfg_i.ov_thr);
        below_q <= (vout_raw_i.code < cfg_i.uv_thr);
        last_q  <= vout_raw_i.code;
      end
    end
  end

  // Arm undervoltage at power good in regulate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= regulate && (armed_q || seq_i.pgood);
    end
  end

  // Count runs of samples beyond the thresholds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ov_run_q <= '0;
      uv_run_q <= '0;
    end else begin
      if (valid_q) begin
        if (!above_q) begin
          ov_run_q <= '0;
        end else if (ov_run_q != RunMax) begin
          ov_run_q <= ov_run_q + 1'b1;
        end
      end
      if (!armed_q) begin
        uv_run_q <= '0;
      end else if (valid_q) begin
        if (!below_q) begin
          uv_run_q <= '0;
        end else if (uv_run_q != RunMax) begin
          uv_run_q <= uv_run_q + 1'b1;
        end
      end
    end
  end

  assign ov_len      = (cfg_i.ov_run == '0) ? RunW'(1) : cfg_i.ov_run;
  assign uv_len      = (cfg_i.uv_run == '0) ? RunW'(1) : cfg_i.uv_run;
  assign ov_cond_o   = (ov_run_q >= ov_len);
  assign uv_cond_o   = armed_q && (uv_run_q >= uv_len);
  assign armed_o     = armed_q;
  assign vout_last_o = last_q;

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, vout_raw_i, seq_i};

  `QD_ASSERT_NEXT(FaultUvDisarmed_A, !regulate, !armed_q && !uv_cond_o)
  `QD_ASSERT_KNOWN(FaultVoutKnown_A, {ov_cond_o, uv_cond_o, armed_o, vout_last_o})

endmodule
