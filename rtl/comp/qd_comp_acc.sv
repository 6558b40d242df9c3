// Compensator history accumulator

`include "qd_assert.svh"

module qd_comp_acc #(
    parameter int unsigned Width = 44,
    parameter int unsigned LowWidth = Width / 2
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    input  logic        [Width-1:0] clear_value_i,
    input  logic                    add_i,
    input  logic signed [Width-1:0] term_i,
    input  logic                    carry_i,
    output logic signed [Width-1:0] sum_o,
    output logic                    settled_o
);

  localparam int unsigned HighWidth = Width - LowWidth;

  logic [ LowWidth-1:0] low_q;
  logic [HighWidth-1:0] high_q;
  logic [HighWidth-1:0] high_term_q;
  logic                 carry_q;
  logic                 high_pending_q;
  logic [   LowWidth:0] low_sum;

  // Add the low half now and the high half one clock later
  assign low_sum = {1'b0, low_q} + {1'b0, term_i[LowWidth-1:0]} + {{LowWidth{1'b0}}, carry_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q          <= '0;
      high_q         <= '0;
      high_term_q    <= '0;
      carry_q        <= 1'b0;
      high_pending_q <= 1'b0;
    end else if (clear_i) begin
      low_q          <= clear_value_i[LowWidth-1:0];
      high_q         <= clear_value_i[Width-1:LowWidth];
      high_term_q    <= '0;
      carry_q        <= 1'b0;
      high_pending_q <= 1'b0;
    end else begin
      if (add_i) begin
        low_q       <= low_sum[LowWidth-1:0];
        carry_q     <= low_sum[LowWidth];
        high_term_q <= term_i[Width-1:LowWidth];
      end
      high_pending_q <= add_i;
      if (high_pending_q) begin
        high_q <= high_q + high_term_q + {{(HighWidth - 1) {1'b0}}, carry_q};
      end
    end
  end

  assign sum_o     = {high_q, low_q};
  assign settled_o = !high_pending_q;

  `QD_ASSERT(AccClearIdle_A, !(clear_i && add_i))

endmodule
