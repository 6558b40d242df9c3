// Fast comparator models

module tb_top_comparators (
    input  logic        clk_i,
    input  real         vout_i,
    input  real         iph_i    [6],
    input  logic [ 7:0] ocp_thr_i,
    input  logic [11:0] ovp_thr_i,
    output logic [ 5:0] ocp_o,
    output logic [ 5:0] zcd_o,
    output logic        ovp_o
);
  import tb_top_pkg::*;

  // Threshold scales of the interface
  real          vout_volts_per_code = 0.004;
  real          ocp_amps_per_code = 0.25;
  real          ocp_amps_zero = -32.0;
  real          zcd_amps = 0.0;

  // Overcurrent comparator rises, each the start of a cycle-by-cycle truncation
  longint       ocp_rises = 0;

  // Pins forced high by a test at any time within a clock, on top of the plant compare
  logic   [5:0] ocp_force = '0;
  logic         ovp_force = 1'b0;
  logic   [5:0] ocp_plant;
  logic   [5:0] zcd_plant;
  logic         ovp_plant;

  assign ocp_o = ocp_plant | ocp_force;
  assign zcd_o = zcd_plant;
  assign ovp_o = ovp_plant | ovp_force;

  // Compare the plant state at every rising edge
  always @(posedge clk_i) begin
    logic [5:0] ocp;
    logic [5:0] zcd;
    logic       ovp;
    real        ocp_amps;
    ocp_amps = ocp_amps_zero + ocp_amps_per_code * real'(ocp_thr_i);
    for (int k = 0; k < 6; k++) begin
      ocp[k] = iph_i[k] > ocp_amps;
      zcd[k] = iph_i[k] < zcd_amps;
    end
    ovp = vout_i > vout_volts_per_code * real'(ovp_thr_i);
    for (int k = 0; k < 6; k++) if (ocp[k] && !ocp_plant[k]) ocp_rises++;
    ocp_plant <= ocp;
    zcd_plant <= zcd;
    ovp_plant <= ovp;
  end

  initial begin
    ocp_plant = '0;
    zcd_plant = '0;
    ovp_plant = 1'b0;
  end

endmodule
