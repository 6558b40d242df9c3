// DPWM next-duty registers

`include "qd_assert.svh"

module qd_dpwm_duty
  import qd_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  duty_t                       duty_min_i,
    input  duty_t                       duty_max_i,
    input  logic        [    TrimW-2:0] trim_limit_i,
    input  duty_word_t                  duty_i,
    input  trim_t       [NumPhases-1:0] trim_i,
    input  phase_mask_t                 kill_i,
    output duty_t       [NumPhases-1:0] next_duty_o,
    output tag_t        [NumPhases-1:0] next_tag_o,
    output phase_mask_t                 next_write_o
);

  localparam int unsigned TrimCmpW = TrimW + 1;
  localparam int unsigned SumW = DutyW + 2;

  typedef logic signed [TrimCmpW-1:0] trim_cmp_t;
  typedef logic signed [SumW-1:0] sum_t;

  // Trim limit
  trim_t       [NumPhases-1:0] trim_q;
  trim_cmp_t                   limit_pos;
  trim_cmp_t                   limit_neg;

  // Sum and clamp
  logic                        sum_valid_q;
  tag_t                        sum_tag_q;
  sum_t        [NumPhases-1:0] sum_q;
  sum_t                        duty_min;
  sum_t                        duty_max;
  duty_t       [NumPhases-1:0] clamped;
  duty_t       [NumPhases-1:0] next_duty_q;
  tag_t        [NumPhases-1:0] next_tag_q;
  phase_mask_t                 next_write_q;

  // Limit each trim one clock ahead of the sum
  assign limit_pos = trim_cmp_t'({1'b0, trim_limit_i});
  assign limit_neg = -limit_pos;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_q <= '0;
    end else begin
      for (int k = 0; k < NumPhases; k++) begin
        if (trim_cmp_t'(trim_i[k]) > limit_pos) begin
          trim_q[k] <= trim_t'(limit_pos);
        end else if (trim_cmp_t'(trim_i[k]) < limit_neg) begin
          trim_q[k] <= trim_t'(limit_neg);
        end else begin
          trim_q[k] <= trim_i[k];
        end
      end
    end
  end

  // Add the trim to the common duty
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      sum_tag_q   <= '0;
      sum_q       <= '0;
    end else begin
      sum_valid_q <= duty_i.valid;
      if (duty_i.valid) begin
        sum_tag_q <= duty_i.tag;
        for (int k = 0; k < NumPhases; k++) begin
          sum_q[k] <= sum_t'({2'b00, duty_i.duty}) + sum_t'(trim_q[k]);
        end
      end
    end
  end

  // Clamp to the duty limits, the minimum winning
  assign duty_min = sum_t'({2'b00, duty_min_i});
  assign duty_max = sum_t'({2'b00, duty_max_i});

  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      if (sum_q[k] < duty_min) begin
        clamped[k] = duty_min_i;
      end else if (sum_q[k] > duty_max) begin
        clamped[k] = (duty_max_i < duty_min_i) ? duty_min_i : duty_max_i;
      end else begin
        clamped[k] = duty_t'(sum_q[k]);
      end
    end
  end

  // Write the next-duty registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_duty_q  <= '0;
      next_tag_q   <= '0;
      next_write_q <= '0;
    end else begin
      for (int k = 0; k < NumPhases; k++) begin
        next_write_q[k] <= sum_valid_q && !kill_i[k];
        if (kill_i[k]) begin
          next_duty_q[k] <= '0;
          next_tag_q[k]  <= '0;
        end else if (sum_valid_q) begin
          next_duty_q[k] <= clamped[k];
          next_tag_q[k]  <= sum_tag_q;
        end
      end
    end
  end

  assign next_duty_o  = next_duty_q;
  assign next_tag_o   = next_tag_q;
  assign next_write_o = next_write_q;

  // Duty path checks
  for (genvar k = 0; k < NumPhases; k++) begin : gen_check
    `QD_ASSERT_IMPL(DutyWithinLimits_A, next_write_q[k] && (duty_min_i <= duty_max_i) && $stable(
                    duty_min_i) && $stable(duty_max_i),
                    (next_duty_q[k] >= duty_min_i) && (next_duty_q[k] <= duty_max_i))
    `QD_ASSERT_NEXT(DutyKillZero_A, kill_i[k], (next_duty_q[k] == '0) && !next_write_q[k])
  end
  `QD_ASSERT(DutyLatency_A, next_write_q == '0 || $past(duty_i.valid, 2))

endmodule
