// Comparator faults

`include "qd_assert.svh"

module qd_fault_fast
  import qd_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  cfg_fault_t                    cfg_i,
    input  phase_timing_t [NumPhases-1:0] timing_i,
    input  phase_mask_t                   hs_i,
    input  phase_mask_t                   ocp_i,
    input  logic                          ovp_i,
    input  logic                          inv_i,
    output phase_mask_t                   ocp_cond_o,
    output logic                          ovp_cond_o
);

  localparam int unsigned RunW = 4;
  localparam logic [RunW-1:0] RunMax = '1;

  phase_mask_t                           hs_q;
  phase_mask_t                           ocp_q;
  phase_mask_t                           truncated;
  phase_mask_t                           limited_d;
  phase_mask_t                           limited_q;
  logic        [NumPhases-1:0][RunW-1:0] run_d;
  logic        [NumPhases-1:0][RunW-1:0] run_q;
  logic        [     RunW-1:0]           ocp_len;
  logic        [          3:0]           count_d;
  logic        [          3:0]           count_q;
  logic        [          3:0]           blank_d;
  logic        [          3:0]           blank_q;
  logic                                  flag_d;
  logic                                  flag_q;
  logic        [          3:0]           deglitch;

  // Recognise a truncation by the pulse ending with the comparator high
  assign truncated = hs_q & ocp_q & ~hs_i;

  // Count consecutive limited periods
  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      limited_d[k] = limited_q[k];
      run_d[k]     = run_q[k];
      if (timing_i[k].period_start) begin
        if (!limited_q[k]) begin
          run_d[k] = '0;
        end
        limited_d[k] = 1'b0;
      end
      if (truncated[k] && !limited_d[k]) begin
        limited_d[k] = 1'b1;
        if (run_d[k] != RunMax) begin
          run_d[k] = run_d[k] + 1'b1;
        end
      end
    end
  end

  assign ocp_len = (cfg_i.ocp_run == '0) ? RunW'(1) : cfg_i.ocp_run;

  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      ocp_cond_o[k] = (run_q[k] >= ocp_len);
    end
  end

  // Deglitch the overvoltage comparator with bounded strobe blanking
  assign deglitch = (cfg_i.ovp_deglitch == '0) ? 4'd1 : cfg_i.ovp_deglitch;

  always_comb begin
    count_d = count_q;
    blank_d = blank_q;
    flag_d  = flag_q;
    if (!ovp_i) begin
      count_d = '0;
      blank_d = '0;
      flag_d  = 1'b0;
    end else if (inv_i && (blank_q < cfg_i.ovp_strobe_limit)) begin
      blank_d = blank_q + 1'b1;
    end else begin
      if (count_q != 4'hF) begin
        count_d = count_q + 1'b1;
      end
      if (count_d >= deglitch) begin
        flag_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hs_q      <= '0;
      ocp_q     <= '0;
      limited_q <= '0;
      run_q     <= '0;
      count_q   <= '0;
      blank_q   <= '0;
      flag_q    <= 1'b0;
    end else begin
      hs_q      <= hs_i;
      ocp_q     <= ocp_i;
      limited_q <= limited_d;
      run_q     <= run_d;
      count_q   <= count_d;
      blank_q   <= blank_d;
      flag_q    <= flag_d;
    end
  end

  assign ovp_cond_o = flag_q;

  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, timing_i};

  `QD_ASSERT_IMPL(FaultOvpBlankOnStrobe_A, blank_d != blank_q && ovp_i, inv_i)
  `QD_ASSERT_NEXT(FaultOvpFirstClock_A, ovp_i && !inv_i && cfg_i.ovp_deglitch <= 4'd1, flag_q)
  `QD_ASSERT_NEXT(FaultOvpLow_A, !ovp_i, !flag_q && count_q == '0 && blank_q == '0)
  `QD_ASSERT_KNOWN(FaultFastKnown_A, {ocp_cond_o, ovp_cond_o})

endmodule
