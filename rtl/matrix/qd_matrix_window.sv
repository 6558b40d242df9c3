// Matrix current windows and their means

`include "qd_assert.svh"

module qd_matrix_window
  import qd_pkg::*;
#(
    parameter int unsigned SumW = IphCodeW + 1
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  phase_current_t [NumPhases-1:0]           current_i,
    input  cluster_codes_t                           codes_i,
    output phase_mask_t                              fresh_o,
    output logic           [NumPhases-1:0][SumW-1:0] sums_o
);

  localparam int unsigned WindowCountW = 4;
  localparam int unsigned WindowTotalW = IphCodeW + WindowCountW;
  localparam int unsigned WindowRecipW = 17;
  localparam int unsigned WindowProductW = WindowTotalW + 1 + WindowRecipW + 1;
  localparam int unsigned WindowShift = 15;

  // Reciprocal of the window count, round(2^16 / c)
  localparam window_recip_table_t WindowReciprocal = window_reciprocal_table();

  typedef logic [NumPhases-1:0][SumW-1:0] sums_t;

  // Sum every before-sample of each phase from the sample after its last peak through its next
  // peak. The mean over the period's cluster samples follows the phase's average current, which
  // on the coupled array the midpoint of its own valley and peak does not.
  typedef logic [WindowTotalW-1:0] window_total_t;
  typedef logic [WindowCountW-1:0] window_count_t;

  window_total_t [NumPhases-1:0] window_total_q;
  window_count_t [NumPhases-1:0] window_count_q;
  phase_mask_t                   window_spoiled_q;
  window_total_t [NumPhases-1:0] window_total_d;
  window_count_t [NumPhases-1:0] window_count_d;
  phase_mask_t                   window_spoiled_d;
  phase_mask_t                   close_d;
  phase_mask_t                   close_q;
  window_total_t [NumPhases-1:0] close_total_q;
  window_count_t [NumPhases-1:0] close_count_q;
  logic                          window_sample;

  assign window_sample = codes_i.valid && !codes_i.after_edge;

  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      window_total_d[k]   = window_total_q[k];
      window_count_d[k]   = window_count_q[k];
      window_spoiled_d[k] = window_spoiled_q[k];
      if (window_sample) begin
        if (codes_i.clean[k] && window_count_q[k] != '1) begin
          window_total_d[k] = window_total_q[k] + WindowTotalW'(codes_i.code[k]);
          window_count_d[k] = window_count_q[k] + WindowCountW'(1);
        end else begin
          window_spoiled_d[k] = 1'b1;
        end
      end
      close_d[k] = current_i[k].valid && !window_spoiled_d[k] && window_count_d[k] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_total_q   <= '0;
      window_count_q   <= '0;
      window_spoiled_q <= '1;
      close_q          <= '0;
      close_total_q    <= '0;
      close_count_q    <= '0;
    end else begin
      close_q <= close_d;
      for (int k = 0; k < NumPhases; k++) begin
        if (current_i[k].valid) begin
          window_total_q[k]   <= '0;
          window_count_q[k]   <= '0;
          window_spoiled_q[k] <= 1'b0;
        end else begin
          window_total_q[k]   <= window_total_d[k];
          window_count_q[k]   <= window_count_d[k];
          window_spoiled_q[k] <= window_spoiled_d[k];
        end
        if (close_d[k]) begin
          close_total_q[k] <= window_total_d[k];
          close_count_q[k] <= window_count_d[k];
        end
      end
    end
  end

  // Twice the window mean in half codes, floor((total * round(2^16 / c) + 2^14) / 2^15)
  phase_mask_t                                     fresh;
  logic        [NumPhases-1:0][WindowProductW-1:0] window_product;
  sums_t                                           window_mean;

  for (genvar k = 0; k < NumPhases; k++) begin : gen_window_mean
    qd_mul_2s #(
        .AWidth      (WindowTotalW + 1),
        .BWidth      (WindowRecipW + 1),
        .ProductWidth(WindowProductW)
    ) u_mean_mul (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (close_q[k]),
        .a_i      ($signed({1'b0, close_total_q[k]})),
        .b_i      ($signed({1'b0, WindowReciprocal[close_count_q[k]]})),
        .valid_o  (fresh[k]),
        .product_o(window_product[k])
    );

    assign window_mean[k] = window_product[k][WindowShift+:SumW] +
        SumW'(window_product[k][WindowShift-1]);

    `QD_ASSERT_IMPL(WindowMeanFits_A, fresh[k],
                    window_product[k][WindowProductW-1:WindowShift+SumW] == '0 &&
                    !(window_product[k][WindowShift+:SumW] == '1 && window_product[k][WindowShift-1]))
  end

  // The valley and peak codes themselves are not used, only the peak's valid
  logic unused_current;
  always_comb begin
    unused_current = 1'b0;
    for (int k = 0; k < NumPhases; k++) begin
      unused_current ^= ^{
        current_i[k].valley,
        current_i[k].peak,
        current_i[k].valley_tainted,
        current_i[k].peak_tainted
      };
    end
  end

  logic unused_product;
  always_comb begin
    unused_product = 1'b0;
    for (int k = 0; k < NumPhases; k++) begin
      unused_product ^= ^window_product[k][WindowShift-2:0];
    end
  end

  // Keep the latest window means, passing a mean that arrives this clock
  sums_t sums_d;
  sums_t sums_q;

  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      sums_d[k] = fresh[k] ? window_mean[k] : sums_q[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_q <= '0;
    end else begin
      sums_q <= sums_d;
    end
  end

  assign fresh_o = fresh;
  assign sums_o  = sums_d;

  `QD_ASSERT_KNOWN(FreshKnown_A, fresh_o)

endmodule
