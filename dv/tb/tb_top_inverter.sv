// Inverter edges timed to the Vout samples

module tb_top_inverter #(
    parameter int EarliestOffset = -2,
    parameter int LatestOffset   = 6
) (
    input logic   clk_i,
    input longint cycle_i,
    input logic   vout_req_i
);
  import "DPI-C" function void tb_plant_edge(input real clocks);

  // Share of Vout samples that get an inverter edge
  int     spike_permille = 0;

  // Statistics
  longint timed_edges = 0;

  longint last_request = -1;
  longint last_spacing = 0;

  // Place an edge near the predicted next Vout sample when drawn. The edge lands in the
  // plant's clock, which the plant stepped once more than the clock that just ended.
  always @(posedge clk_i) begin
    if (vout_req_i === 1'b1) begin
      if (last_request >= 0) last_spacing = cycle_i - last_request;
      last_request = cycle_i;
      if (last_spacing > 0 && spike_permille > 0 && $urandom_range(999, 0) < spike_permille) begin
        tb_plant_edge(real'(last_spacing) + real'($urandom_range(LatestOffset - EarliestOffset, 0
                      )) + real'(EarliestOffset));
        timed_edges++;
      end
    end
  end

endmodule
