// Simulation model of the fakeram7_256x32 macro

// The module takes the macro's own name and pin names so that a netlist and
// the wrapper bind to it unchanged. Synthesis reads the macro from its
// liberty file instead.
`ifndef SYNTHESIS

`include "qd_assert.svh"

// verilator lint_off DECLFILENAME
// verilog_lint: waive module-filename
module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  localparam int unsigned Depth = 256;
  localparam int unsigned Width = 32;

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

// verilator lint_on DECLFILENAME

`endif
