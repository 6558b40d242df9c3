// Duty reference from the compensator words

`include "qd_assert.svh"

module qd_transient_duty
  import qd_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    collect_i,
    input  logic                    clear_i,
    input  logic                    duty_valid_i,
    input  duty_t                   duty_i,
    input  logic signed [DutyW-1:0] term_i,
    input  duty_t                   fallback_i,
    output duty_t                   duty_o,
    output logic                    ready_o,
    output logic signed [DutyW-1:0] term_o
);

  localparam int unsigned BlockShift = 4;
  localparam int unsigned SumW = DutyW + BlockShift;

  logic        [      SumW-1:0] sum_q;
  logic        [BlockShift-1:0] count_q;
  duty_t                        newest_q;
  duty_t                        older_q;
  logic signed [     DutyW-1:0] newest_term_q;
  logic signed [     DutyW-1:0] older_term_q;
  logic        [           1:0] blocks_q;
  logic        [      SumW-1:0] sum_next;

  assign sum_next = (count_q == '0) ? SumW'(duty_i) : sum_q + SumW'(duty_i);

  // Average blocks of 16 words and keep the two newest, each with its load term
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q         <= '0;
      count_q       <= '0;
      newest_q      <= '0;
      older_q       <= '0;
      newest_term_q <= '0;
      older_term_q  <= '0;
      blocks_q      <= '0;
    end else if (clear_i) begin
      count_q  <= '0;
      blocks_q <= '0;
    end else if (!collect_i) begin
      count_q <= '0;
    end else if (duty_valid_i) begin
      sum_q   <= sum_next;
      count_q <= count_q + BlockShift'(1);
      if (count_q == '1) begin
        newest_q      <= duty_t'(sum_next >> BlockShift);
        older_q       <= newest_q;
        newest_term_q <= term_i;
        older_term_q  <= newest_term_q;
        if (blocks_q != 2'd2) begin
          blocks_q <= blocks_q + 2'd1;
        end
      end
    end
  end

  // Use the older block, which ends at least 16 words before an entry
  assign ready_o = blocks_q == 2'd2;
  assign duty_o  = ready_o ? older_q : fallback_i;
  assign term_o  = older_term_q;

  `QD_ASSERT(TrnDutyBlocks_A, blocks_q <= 2'd2)
  `QD_ASSERT_KNOWN(TrnDutyKnown_A, {duty_o, ready_o, term_o})

endmodule
