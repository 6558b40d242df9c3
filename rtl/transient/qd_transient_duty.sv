// Duty reference and handback duty

`include "qd_assert.svh"

module qd_transient_duty
  import qd_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    collect_i,
    input  logic                    clear_i,
    input  logic                    control_valid_i,
    input  duty_t                   control_i,
    input  logic                    duty_valid_i,
    input  duty_t                   duty_i,
    input  logic signed [DutyW-1:0] term_i,
    input  duty_t                   fallback_i,
    output duty_t                   duty_o,
    output duty_t                   handback_o
);

  localparam int unsigned BlockShift = 4;
  localparam int unsigned SumW = DutyW + BlockShift;
  localparam int unsigned BaseW = DutyW + 2;
  localparam int unsigned HandbackW = BaseW + 1;

  // Average blocks of 16 values of u and keep the two newest, each with its load term
  logic        [      SumW-1:0] control_sum_q;
  logic        [BlockShift-1:0] control_count_q;
  duty_t                        control_newest_q;
  duty_t                        control_older_q;
  logic signed [     DutyW-1:0] newest_term_q;
  logic signed [     DutyW-1:0] older_term_q;
  logic        [           1:0] control_blocks_q;
  logic        [      SumW-1:0] control_sum_next;
  logic                         control_ready;

  assign control_sum_next = (control_count_q == '0) ? SumW'(control_i) :
      control_sum_q + SumW'(control_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_sum_q    <= '0;
      control_count_q  <= '0;
      control_newest_q <= '0;
      control_older_q  <= '0;
      newest_term_q    <= '0;
      older_term_q     <= '0;
      control_blocks_q <= '0;
    end else if (clear_i) begin
      control_count_q  <= '0;
      control_blocks_q <= '0;
    end else if (!collect_i) begin
      control_count_q <= '0;
    end else if (control_valid_i) begin
      control_sum_q   <= control_sum_next;
      control_count_q <= control_count_q + BlockShift'(1);
      if (control_count_q == '1) begin
        control_newest_q <= duty_t'(control_sum_next >> BlockShift);
        control_older_q  <= control_newest_q;
        newest_term_q    <= term_i;
        older_term_q     <= newest_term_q;
        if (control_blocks_q != 2'd2) begin
          control_blocks_q <= control_blocks_q + 2'd1;
        end
      end
    end
  end

  // Average the duty words the same way for the duty reference
  logic  [      SumW-1:0] duty_sum_q;
  logic  [BlockShift-1:0] duty_count_q;
  duty_t                  duty_newest_q;
  duty_t                  duty_older_q;
  logic  [           1:0] duty_blocks_q;
  logic  [      SumW-1:0] duty_sum_next;

  assign duty_sum_next = (duty_count_q == '0) ? SumW'(duty_i) : duty_sum_q + SumW'(duty_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      duty_sum_q    <= '0;
      duty_count_q  <= '0;
      duty_newest_q <= '0;
      duty_older_q  <= '0;
      duty_blocks_q <= '0;
    end else if (clear_i) begin
      duty_count_q  <= '0;
      duty_blocks_q <= '0;
    end else if (!collect_i) begin
      duty_count_q <= '0;
    end else if (duty_valid_i) begin
      duty_sum_q   <= duty_sum_next;
      duty_count_q <= duty_count_q + BlockShift'(1);
      if (duty_count_q == '1) begin
        duty_newest_q <= duty_t'(duty_sum_next >> BlockShift);
        duty_older_q  <= duty_newest_q;
        if (duty_blocks_q != 2'd2) begin
          duty_blocks_q <= duty_blocks_q + 2'd1;
        end
      end
    end
  end

  // Use the older blocks, which end at least 16 words before an entry
  assign control_ready = control_blocks_q == 2'd2;
  assign duty_o = (duty_blocks_q == 2'd2) ? duty_older_q : fallback_i;

  // Remove the load term of the block and add the present one
  logic signed [    BaseW-1:0] base_q;
  logic signed [HandbackW-1:0] handback_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
    end else begin
      base_q <= $signed({2'b00, control_older_q}) - BaseW'(older_term_q);
    end
  end

  assign handback_sum = HandbackW'(base_q) + HandbackW'(term_i);

  always_comb begin
    if (!control_ready) begin
      handback_o = fallback_i;
    end else if (handback_sum < 0) begin
      handback_o = '0;
    end else if (handback_sum > $signed(HandbackW'(2 ** DutyW - 1))) begin
      handback_o = '1;
    end else begin
      handback_o = duty_t'(handback_sum);
    end
  end

  `QD_ASSERT(TrnDutyBlocks_A, (control_blocks_q <= 2'd2) && (duty_blocks_q <= 2'd2))
  `QD_ASSERT_KNOWN(TrnDutyKnown_A, {duty_o, control_ready, handback_o})

endmodule
