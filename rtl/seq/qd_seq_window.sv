// Sequencer Vout window and Vin code

`include "qd_assert.svh"

module qd_seq_window
  import qd_pkg::*;
#(
    parameter int unsigned FillSamples = 16
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  vout_sample_t vout_i,
    input  aux_sample_t  aux_i,
    output seq_sum_t     sum16_o,
    output seq_sum_t     sum12_o,
    output logic         filled_o,
    output aux_code_t    vin_o,
    output logic         vin_valid_o
);

  localparam int unsigned WindowDepth = SeqWindowDepth;
  localparam int unsigned ErrorDepth = GridPoints;
  localparam int unsigned SumW = SeqSumW;
  localparam int unsigned FillW = $clog2(FillSamples + 1);

  vout_code_t             code_q      [WindowDepth];
  logic       [ SumW-1:0] sum16_q;
  logic       [ SumW-1:0] sum12_q;
  logic       [FillW-1:0] fill_q;
  aux_code_t              vin_q;
  logic                   vin_valid_q;

  logic       [   SumW:0] sum16_next;
  logic       [   SumW:0] sum12_next;
  logic                   unused_bits;

  // Check parameters
  if (FillSamples < 1 || FillSamples > WindowDepth) begin : gen_fill_error
    $error("qd_seq_window needs FillSamples from 1 to 16");
  end

  // Add the new code and drop the oldest of each sum
  assign sum16_next = {1'b0, sum16_q} + (SumW + 1)'(vout_i.code) -
      (SumW + 1)'(code_q[WindowDepth-1]);
  assign sum12_next = {1'b0, sum12_q} + (SumW + 1)'(vout_i.code) -
      (SumW + 1)'(code_q[ErrorDepth-1]);

  // Shift the window on every clean sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < WindowDepth; i++) begin
        code_q[i] <= '0;
      end
      sum16_q <= '0;
      sum12_q <= '0;
      fill_q  <= '0;
    end else if (vout_i.valid) begin
      for (int i = WindowDepth - 1; i > 0; i--) begin
        code_q[i] <= code_q[i-1];
      end
      code_q[0] <= vout_i.code;
      sum16_q   <= sum16_next[SumW-1:0];
      sum12_q   <= sum12_next[SumW-1:0];
      if (fill_q != FillW'(FillSamples)) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  // Keep the newest untainted Vin code
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vin_q       <= '0;
      vin_valid_q <= 1'b0;
    end else if (aux_i.valid && aux_i.chan == AuxVin && !aux_i.tainted) begin
      vin_q       <= aux_i.code;
      vin_valid_q <= 1'b1;
    end
  end

  // The sums never leave their range, so the carry is dropped
  assign unused_bits = ^{sum16_next[SumW], sum12_next[SumW], vout_i.tag, vout_i.substituted,
                         vout_i.missing};

  assign sum16_o = sum16_q;
  assign sum12_o = sum12_q;
  assign filled_o = fill_q == FillW'(FillSamples);
  assign vin_o = vin_q;
  assign vin_valid_o = vin_valid_q;

  `QD_ASSERT(SeqFillBound_A, fill_q <= FillW'(FillSamples))
  `QD_ASSERT(SeqSumOrder_A, sum12_q <= sum16_q)

endmodule
