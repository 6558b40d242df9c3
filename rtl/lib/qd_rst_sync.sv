// Reset synchronizer

`include "qd_assert.svh"

module qd_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [Stages-1:0] chain_q;

  // Assert at once, release through the chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
    end else begin
      chain_q <= {chain_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = chain_q[Stages-1];

  // Check parameters
  if (Stages < 2) begin : gen_stages_error
    $error("qd_rst_sync needs at least two stages");
  end

  `QD_ASSERT(RstReleaseChain_A, !rst_no || (&chain_q))

endmodule
