// Outstanding conversion tracker

`include "qd_assert.svh"

module qd_sample_track
  import qd_pkg::*;
#(
    parameter int unsigned TrackTagW = 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [          7:0] inv_late_i,
    input  logic                 req_i,
    input  logic [TrackTagW-1:0] tag_i,
    input  logic                 own_i,
    input  logic                 inv_recent_i,
    input  logic                 inv_rise_i,
    input  logic                 data_valid_i,
    output logic                 busy_o,
    output logic [TrackTagW-1:0] tag_o,
    output logic                 take_o,
    output logic                 lost_o,
    output logic                 tainted_o
);

  localparam int unsigned AgeW = 6;
  localparam logic [AgeW-1:0] AgeMissing = AgeW'(AdcLatencyMax + 1);

  logic                 wait_q;
  logic [     AgeW-1:0] age_q;
  logic [TrackTagW-1:0] tag_q;
  logic                 taint_q;
  logic                 late_hit;
  logic                 take;
  logic                 lost;

  // Wait for the valid of the outstanding request
  assign late_hit = inv_rise_i && ({2'b00, age_q} <= inv_late_i);
  assign take     = wait_q && data_valid_i && (age_q <= AgeW'(AdcLatencyMax));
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

  assign busy_o    = wait_q;
  assign tag_o     = tag_q;
  assign take_o    = take;
  assign lost_o    = lost;
  assign tainted_o = taint_q || late_hit;

  `QD_ASSERT(SingleOutstanding_A, req_i |-> !wait_q)
  `QD_ASSERT(TakeOrLost_A, !(take && lost))
  `QD_ASSERT_KNOWN(BusyKnown_A, busy_o)

endmodule
