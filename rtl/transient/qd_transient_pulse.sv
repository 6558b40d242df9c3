// Forced pulse timer of one phase

`include "qd_assert.svh"

module qd_transient_pulse
  import qd_pkg::*;
#(
    parameter int unsigned CountW = 9
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              start_i,
    input  logic              pulse_i,
    input  logic              cbc_i,
    input  logic [CountW-1:0] on_clocks_i,
    input  logic [CountW-1:0] rest_clocks_i,
    output logic              on_o
);

  logic              on_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_next;

  assign count_next = count_q + CountW'(1);

  // Pulse until the limit or the maximum, then rest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_q    <= 1'b0;
      count_q <= '0;
    end else if (start_i) begin
      on_q    <= 1'b1;
      count_q <= '0;
    end else if (!pulse_i) begin
      on_q    <= 1'b0;
      count_q <= '0;
    end else if (on_q) begin
      if (cbc_i || count_next >= on_clocks_i) begin
        on_q    <= 1'b0;
        count_q <= '0;
      end else begin
        count_q <= count_next;
      end
    end else if (count_next >= rest_clocks_i && !cbc_i) begin
      on_q    <= 1'b1;
      count_q <= '0;
    end else if (count_next < rest_clocks_i) begin
      count_q <= count_next;
    end
  end

  assign on_o = on_q;

  `QD_ASSERT_IMPL(TrnPulseBounded_A, on_q, count_q < on_clocks_i || $past(start_i) || $changed
                  (on_clocks_i))
  `QD_ASSERT_NEXT(TrnPulseLimitEnds_A, on_q && pulse_i && !start_i && cbc_i, !on_q)
  `QD_ASSERT_KNOWN(TrnPulseKnown_A, on_o)

endmodule
