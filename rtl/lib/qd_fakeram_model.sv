// Behavioral core of the fakeram macro models

`ifndef SYNTHESIS

`include "qd_assert.svh"

module qd_fakeram_model #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    parameter int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    Width-1:0] wd_in,
    output logic [    Width-1:0] rd_out
);

  logic [Width-1:0] mem_q[Depth];

  // Write a word
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  // Read a word, output holds otherwise
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end
  end

  `QD_ASSERT(MacroCtrlKnown_A, !ce_in || !$isunknown({we_in, addr_in}), clk, 1'b1)

endmodule

`endif
