// Input voltage and temperature faults

`include "qd_assert.svh"

module qd_fault_aux
  import qd_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  cfg_fault_t  cfg_i,
    input  aux_sample_t aux_i,
    output logic        vin_uv_cond_o,
    output logic        ot_cond_o,
    output logic        ot_warn_cond_o,
    output aux_code_t   vin_last_o
);

  logic                   vin_sample;
  logic                   temp_sample;
  logic      [AuxCodeW:0] vin_release;
  logic      [AuxCodeW:0] temp_lowered;
  logic                   vin_uv_q;
  logic                   ot_q;
  logic                   ot_warn_q;
  aux_code_t              vin_last_q;

  assign vin_sample   = aux_i.valid && !aux_i.tainted && (aux_i.chan == AuxVin);
  assign temp_sample  = aux_i.valid && !aux_i.tainted && (aux_i.chan == AuxTemp);

  // Release levels, one bit wider so that they never wrap
  assign vin_release  = {1'b0, cfg_i.vin_uv_thr} + {1'b0, cfg_i.vin_uv_hyst};
  assign temp_lowered = {1'b0, aux_i.code} + {1'b0, cfg_i.ot_hyst};

  // Update the states with hysteresis
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vin_uv_q   <= 1'b0;
      ot_q       <= 1'b0;
      ot_warn_q  <= 1'b0;
      vin_last_q <= '0;
    end else begin
      if (vin_sample) begin
        vin_last_q <= aux_i.code;
        if (aux_i.code < cfg_i.vin_uv_thr) begin
          vin_uv_q <= 1'b1;
        end else if ({1'b0, aux_i.code} >= vin_release) begin
          vin_uv_q <= 1'b0;
        end
      end
      if (temp_sample) begin
        if (aux_i.code > cfg_i.ot_thr) begin
          ot_q <= 1'b1;
        end else if (temp_lowered <= {1'b0, cfg_i.ot_thr}) begin
          ot_q <= 1'b0;
        end
        if (aux_i.code > cfg_i.ot_warn_thr) begin
          ot_warn_q <= 1'b1;
        end else if (temp_lowered <= {1'b0, cfg_i.ot_warn_thr}) begin
          ot_warn_q <= 1'b0;
        end
      end
    end
  end

  assign vin_uv_cond_o  = vin_uv_q;
  assign ot_cond_o      = ot_q;
  assign ot_warn_cond_o = ot_warn_q;
  assign vin_last_o     = vin_last_q;

  logic unused_inputs;
  assign unused_inputs = ^cfg_i;

  `QD_ASSERT_NEXT(FaultVinUvSet_A, vin_sample && aux_i.code < cfg_i.vin_uv_thr, vin_uv_q)
  `QD_ASSERT_NEXT(FaultOtSet_A, temp_sample && aux_i.code > cfg_i.ot_thr, ot_q)
  `QD_ASSERT_KNOWN(FaultAuxKnown_A, {vin_uv_cond_o, ot_cond_o, ot_warn_cond_o, vin_last_o})

endmodule
