// Sequencer power good

`include "qd_assert.svh"

module qd_seq_pgood
  import qd_pkg::*;
#(
    parameter int unsigned PgoodCountW = 16
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic       [11:0] window_i,
    input  logic       [15:0] delay_i,
    input  logic              sample_valid_i,
    input  vout_code_t        code_i,
    input  ref_t              vref_i,
    input  logic              master_start_i,
    input  logic              regulate_i,
    input  logic              regulate_next_i,
    input  logic              soft_start_i,
    input  logic              fault_i,
    output logic              below_o,
    output logic              near_o,
    output logic              over_o,
    output logic              pgood_o
);

  localparam int unsigned WindowW = 12;
  localparam int unsigned DelayW = 16;
  localparam int unsigned BoundW = RefW + 2;
  localparam int unsigned NearShift = 7;
  localparam int unsigned OverShift = 5;

  logic signed [     BoundW-1:0] low_q;
  logic signed [     BoundW-1:0] high_q;
  logic                          inside_q;
  logic                          below_q;
  ref_t                          close_bound_q;
  logic                          close_q;
  logic        [         RefW:0] over_bound_q;
  logic                          over_q;
  logic        [PgoodCountW-1:0] count_q;
  logic                          pgood_q;

  logic signed [     BoundW-1:0] window_scaled;
  logic signed [     BoundW-1:0] code_scaled;
  logic                          counted;

  assign window_scaled = $signed(
      {{(BoundW - WindowW - RefFracW) {1'b0}}, window_i, {RefFracW{1'b0}}}
  );
  assign code_scaled = $signed({{(BoundW - RefW) {1'b0}}, code_i, {RefFracW{1'b0}}});

  // Count against the delay in the wider of the two widths
  if (PgoodCountW >= DelayW) begin : gen_count_wide
    assign counted = count_q >= PgoodCountW'(delay_i);
  end else begin : gen_count_narrow
    assign counted = DelayW'(count_q) >= delay_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q    <= '0;
      high_q   <= '0;
      inside_q <= 1'b0;
      below_q  <= 1'b0;
      close_bound_q   <= '0;
      close_q  <= 1'b0;
      over_bound_q <= '0;
      over_q   <= 1'b0;
      count_q  <= '0;
      pgood_q  <= 1'b0;
    end else begin
      // Window bounds around the reference
      low_q <= $signed({2'b00, vref_i}) - window_scaled;
      high_q <= $signed({2'b00, vref_i}) + window_scaled;
      close_bound_q <= vref_i - (vref_i >> NearShift);
      over_bound_q <= {1'b0, vref_i} + {1'b0, vref_i >> OverShift};

      // Check every clean sample
      if (sample_valid_i) begin
        inside_q <= code_scaled >= low_q && code_scaled <= high_q;
        below_q  <= code_scaled <= $signed({2'b00, vref_i});
        close_q  <= code_scaled >= $signed({2'b00, close_bound_q});
      end

      // Flag an overshoot only for samples taken in soft start
      if (!soft_start_i) begin
        over_q <= 1'b0;
      end else if (sample_valid_i) begin
        over_q <= code_scaled > $signed({1'b0, over_bound_q});
      end

      // Count master periods inside the window while regulating
      if (!regulate_i || fault_i || !inside_q) begin
        count_q <= '0;
      end else if (master_start_i && !counted && count_q != '1) begin
        count_q <= count_q + 1'b1;
      end

      pgood_q <= regulate_i && regulate_next_i && !fault_i && inside_q && counted;
    end
  end

  assign below_o = below_q;
  assign near_o  = close_q;
  assign over_o  = over_q;
  assign pgood_o = pgood_q;

  `QD_ASSERT_NEXT(SeqPgoodNeedsRegulate_A, !regulate_next_i, !pgood_q)
  `QD_ASSERT_NEXT(SeqPgoodFault_A, fault_i, !pgood_q)

endmodule
