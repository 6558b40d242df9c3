// Gate edge cell model

// Rebuilds the fine-resolved edges of one gate. A gate that differs between
// clock c - 1 and clock c makes its coarse transition at the start of clock c
// and the cell delays it by the code of clock c, so the edge is at 16 c + f.
// The code must be the same in clock c - 1, which is what the macro needs to
// be set one clock before the coarse transition and held through the clock
// after it. The event comes out one clock later.
module tb_edge_cell #(
    parameter string Name = "gate"
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  longint       cycle_i,
    input  logic         gate_i,
    input  logic   [3:0] fine_i,
    output logic         edge_o,
    output logic         level_o,
    output longint       time_o,
    output logic   [3:0] code_o
);
  import tb_dpwm_pkg::*;

  logic       gate_q;
  logic [3:0] fine_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_q  <= 1'b0;
      fine_q  <= '0;
      edge_o  <= 1'b0;
      level_o <= 1'b0;
      time_o  <= 0;
      code_o  <= '0;
    end else begin
      // Flag unknown gate values
      if ($isunknown({gate_i, fine_i})) check_fail($sformatf("%s gate or fine code unknown", Name));

      // Place a new coarse transition
      edge_o <= 1'b0;
      if (gate_i !== gate_q) begin
        check(fine_i == fine_q, $sformatf(
              "%s fine code %0d at coarse clock %0d was %0d one clock before",
              Name,
              fine_i,
              cycle_i,
              fine_q
              ));
        edge_o  <= 1'b1;
        level_o <= gate_i;
        time_o  <= cycle_i * FineSteps + longint'(fine_i);
        code_o  <= fine_i;
      end
      gate_q <= gate_i;
      fine_q <= fine_i;
    end
  end

endmodule
