// Telemetry low-pass filter

`include "qd_assert.svh"

module qd_telem_filter
  import qd_pkg::*;
#(
    parameter int unsigned SampleW = 12,
    parameter bit          Signed  = 1'b0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [                   3:0] shift_i,
    input  logic                          valid_i,
    input  logic [           SampleW-1:0] sample_i,
    output logic [SampleW+TelemFracW-1:0] value_o
);

  localparam int unsigned StateW = SampleW + TelemFracW;
  localparam int unsigned CalcW = StateW + 1;

  logic                      valid_q;
  logic                      seeded_q;
  logic        [SampleW-1:0] sample_q;
  logic        [ StateW-1:0] state_q;
  logic signed [  CalcW-1:0] state_ext;
  logic signed [  CalcW-1:0] sample_ext;
  logic signed [  CalcW-1:0] next_state;

  // Register the sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      sample_q <= '0;
    end else begin
      valid_q <= valid_i;
      if (valid_i) begin
        sample_q <= sample_i;
      end
    end
  end

  // Widen with the sign of the channel
  assign state_ext = Signed ? CalcW'($signed(state_q)) : CalcW'(state_q);
  assign sample_ext = Signed ? CalcW'($signed(
      {sample_q, {TelemFracW{1'b0}}}
  )) : CalcW'({sample_q, {TelemFracW{1'b0}}});

  // Leak a fraction of the state and add the scaled sample
  assign next_state = state_ext - (state_ext >>> shift_i) + (sample_ext >>> shift_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seeded_q <= 1'b0;
      state_q  <= '0;
    end else if (valid_q) begin
      seeded_q <= 1'b1;
      state_q  <= seeded_q ? next_state[StateW-1:0] : {sample_q, {TelemFracW{1'b0}}};
    end
  end

  assign value_o = state_q;

  // The state stays inside the sample range
  `QD_ASSERT_IMPL(NoOverflow_A, valid_q && seeded_q,
                  next_state[CalcW-1] == (Signed ? next_state[StateW-1] : 1'b0))
  `QD_ASSERT_KNOWN(ValidKnown_A, valid_i)

endmodule
