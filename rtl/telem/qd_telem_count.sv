// Saturating event counter

`include "qd_assert.svh"

module qd_telem_count
  import qd_pkg::*;
#(
    parameter int unsigned IncW = 3
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [       IncW-1:0] inc_i,
    output logic [TelemCountW-1:0] count_o
);

  localparam logic [TelemCountW-1:0] CountMax = '1;

  logic [   IncW-1:0] inc_q;
  logic [TelemCountW:0] sum;
  logic [TelemCountW-1:0] count_q;

  // Add the registered increment and stop at the top
  assign sum = {1'b0, count_q} + (TelemCountW + 1)'(inc_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q   <= '0;
      count_q <= '0;
    end else begin
      inc_q   <= inc_i;
      count_q <= sum[TelemCountW] ? CountMax : sum[TelemCountW-1:0];
    end
  end

  assign count_o = count_q;

  `QD_ASSERT_NEXT(NeverWraps_A, 1'b1, count_q >= $past(count_q))
  `QD_ASSERT_KNOWN(IncKnown_A, inc_i)

endmodule
