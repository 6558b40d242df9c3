// Inverter strobe edge detector

`include "qd_assert.svh"

module qd_sample_strobe
  import qd_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       inv_strobe_i,
    input  logic [7:0] inv_after_i,
    output logic       rise_o,
    output logic       recent_o
);

  localparam int unsigned SinceW = 9;
  localparam logic [SinceW-1:0] SinceMax = '1;

  logic              strobe_sync;
  logic              strobe_q;
  logic [SinceW-1:0] since_q;

  // Synchronize the pin
  qd_sync2 #(
      .Width(1)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (inv_strobe_i),
      .q_o   (strobe_sync)
  );

  // Count clocks since the last rising edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= 1'b0;
      since_q  <= SinceMax;
    end else begin
      strobe_q <= strobe_sync;
      if (rise_o) begin
        since_q <= SinceW'(1);
      end else if (since_q != SinceMax) begin
        since_q <= since_q + SinceW'(1);
      end
    end
  end

  assign rise_o   = strobe_sync && !strobe_q;
  assign recent_o = rise_o || (since_q <= {1'b0, inv_after_i});

  `QD_ASSERT_KNOWN(RiseKnown_A, rise_o)

endmodule
