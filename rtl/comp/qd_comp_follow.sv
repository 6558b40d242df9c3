// Compensator reference feed-forward

`include "qd_assert.svh"

module qd_comp_follow
  import qd_pkg::*;
#(
    parameter int unsigned StepW = 32
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  ref_t                    vref_i,
    input  logic                    follow_i,
    input  logic                    accept_i,
    input  logic                    commit_i,
    output logic signed [StepW-1:0] step_o
);

  localparam int unsigned RecipW = 16;
  localparam int unsigned OperandW = RefW + 1;
  localparam int unsigned ProductW = RecipW + OperandW;
  localparam int unsigned FedShift = 4;
  localparam logic signed [RecipW-1:0] NominalRecip = RecipW'(VinNominalRecip);

  // Uref(vref) lies below 2^31, so it and the step fit in StepW bits
  typedef logic signed [StepW-1:0] fed_t;

  ref_t                       ref_q;
  logic                       follow_q;
  ref_t                       sample_ref_q;
  logic                       sample_follow_q;
  fed_t                       fed_q;
  logic                       fed_valid_q;
  logic signed [   StepW-1:0] step_q;

  logic                       product_valid;
  logic signed [ProductW-1:0] product;
  fed_t                       fed_new;
  fed_t                       fed_step;

  // Keep the reference and the follow flag of the clock before a sample, as the error uses them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q           <= '0;
      follow_q        <= 1'b0;
      sample_ref_q    <= '0;
      sample_follow_q <= 1'b0;
    end else begin
      ref_q    <= vref_i;
      follow_q <= follow_i;
      if (accept_i) begin
        sample_ref_q    <= ref_q;
        sample_follow_q <= follow_q;
      end
    end
  end

  // Turn the reference into u, 22370 / 2^20 duty LSB per reference LSB
  qd_mul_2s #(
      .AWidth(RecipW),
      .BWidth(OperandW)
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (1'b1),
      .a_i      (NominalRecip),
      .b_i      ($signed({1'b0, sample_ref_q})),
      .valid_o  (product_valid),
      .product_o(product)
  );

  assign fed_new  = product[FedShift+:StepW];
  assign fed_step = fed_new - fed_q;

  // Form the step from the reference of the last commit, settled from clock c + 4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (sample_follow_q && fed_valid_q) begin
      step_q <= fed_step;
    end else begin
      step_q <= '0;
    end
  end

  // Take the reference of every committed sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fed_q       <= '0;
      fed_valid_q <= 1'b0;
    end else if (commit_i) begin
      fed_q       <= fed_new;
      fed_valid_q <= sample_follow_q;
    end
  end

  assign step_o = step_q;

  logic unused_product;
  assign unused_product = ^{product_valid, product[FedShift-1:0], product[ProductW-1:FedShift+StepW]};

  `QD_ASSERT(CompFollowQuiet_A, !sample_follow_q |-> ##1 (step_q == '0))
  `QD_COVER(CompFollowStep_C, commit_i && (step_q != '0))

endmodule
