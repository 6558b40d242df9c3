// Matrix row pipeline

`include "qd_assert.svh"

module qd_matrix_row
  import qd_pkg::*;
#(
    parameter int unsigned SumW = IphCodeW + 1
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          issue_i,
    input  logic           [PhaseIdxW-1:0]                issue_phase_i,
    input  logic           [NumPhases-1:0][     SumW-1:0] issue_sums_i,
    input  phase_mask_t                                   issue_mask_i,
    input  logic                                          issue_good_i,
    input  phase_mask_t                                   keep_i,
    input  matrix_coef_t   [NumPhases-1:0][NumPhases-1:0] bank_i,
    input  logic           [         15:0]                gain_i,
    input  logic           [          3:0]                shift_i,
    input  matrix_integ_t  [NumPhases-1:0]                integ_i,
    input  matrix_row_t    [NumPhases-1:0]                last_i,
    output logic                                          bank_read_o,
    output logic                                          done_o,
    output logic           [PhaseIdxW-1:0]                done_phase_o,
    output logic                                          write_o,
    output phase_mask_t                                   write_mask_o,
    output matrix_update_t [NumPhases-1:0]                write_update_o,
    output matrix_row_t                                   write_row_o
);

  localparam int unsigned CountW = 3;
  localparam int unsigned PairW = SumW + 1;
  localparam int unsigned TotalW = SumW + 3;
  localparam int unsigned ScaledW = SumW + 3;
  localparam int unsigned DiffW = SumW + 4;
  localparam int unsigned DoubleDiffW = DiffW + 1;
  localparam int unsigned RecipW = 17;
  localparam int unsigned RecipSignedW = RecipW + 1;
  localparam int unsigned ErrorProductW = DoubleDiffW + RecipSignedW;
  localparam int unsigned ErrW = 12;
  localparam int unsigned ErrShift = 17;
  localparam int unsigned TermW = MatrixCoefW + ErrW;
  localparam int unsigned RowSumW = 31;
  localparam int unsigned RowShift = 15;
  localparam logic signed [RowSumW-1:0] RowHalf = RowSumW'(1) <<< (RowShift - 1);
  localparam int unsigned BlendW = MatrixRowW + MatrixPropShift + 2;
  localparam int unsigned GainSignedW = 17;
  localparam int unsigned StepProductW = BlendW + GainSignedW;
  localparam int unsigned StepSatW = 29;
  localparam int unsigned NewTrimW = StepSatW + 2;
  localparam int unsigned ColumnW = 3;
  localparam int unsigned TrimPairW = MatrixIntegW + 1;
  localparam int unsigned TrimTotalW = MatrixIntegW + 3;
  localparam int unsigned MeanProductW = TrimTotalW + RecipSignedW;
  localparam int unsigned MeanShift = 16;
  localparam int unsigned MeanW = MatrixIntegW + 1;
  localparam int unsigned ShareProductW = StepSatW + RecipSignedW;

  typedef logic [PhaseIdxW-1:0] phase_idx_t;
  typedef logic [ColumnW-1:0] column_t;

  // Reciprocal of the active count, round(2^16 / N)
  localparam count_recip_table_t Reciprocal = count_reciprocal_table(16);

  // Row tag that travels with each stage
  typedef struct packed {
    logic        valid;
    phase_idx_t  phase;
    logic        good;
    phase_mask_t mask;
  } row_tag_t;

  // Column tag that travels with each column
  typedef struct packed {
    logic        valid;
    phase_idx_t  phase;
    logic        good;
    phase_mask_t mask;
    column_t     column;
  } column_tag_t;

  function automatic row_tag_t keep_row(row_tag_t tag, phase_mask_t keep);
    row_tag_t result;
    result       = tag;
    result.valid = tag.valid && keep[tag.phase];
    return result;
  endfunction

  function automatic column_tag_t keep_column(column_tag_t tag, phase_mask_t keep);
    column_tag_t result;
    result       = tag;
    result.valid = tag.valid && keep[tag.phase];
    return result;
  endfunction

  // Snapshot registers
  row_tag_t                              snap_tag_q;
  logic        [NumPhases-1:0][SumW-1:0] snap_sums_q;
  phase_mask_t                           snap_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_tag_q  <= '0;
      snap_sums_q <= '0;
      snap_mask_q <= '0;
    end else begin
      snap_tag_q <= '{
          valid: issue_i && keep_i[issue_phase_i],
          phase: issue_phase_i,
          good: issue_good_i,
          mask: issue_mask_i
      };
      if (issue_i) begin
        snap_sums_q <= issue_sums_i;
        snap_mask_q <= issue_mask_i;
      end
    end
  end

  // Pair sums, count and reciprocal
  logic        [          2:0][PairW-1:0] pair_d;
  logic        [          2:0][PairW-1:0] pair_q;
  logic        [NumPhases-1:0][ SumW-1:0] masked_sums;
  logic        [   CountW-1:0]            count_d;
  row_tag_t                               pair_tag_q;
  logic        [NumPhases-1:0][ SumW-1:0] pair_sums_q;
  phase_mask_t                            pair_mask_q;
  logic        [   CountW-1:0]            pair_count_q;

  always_comb begin
    for (int j = 0; j < NumPhases; j++) begin
      masked_sums[j] = snap_mask_q[j] ? snap_sums_q[j] : '0;
    end
    for (int p = 0; p < 3; p++) begin
      pair_d[p] = PairW'(masked_sums[2*p]) + PairW'(masked_sums[2*p+1]);
    end
    count_d = CountW'($countones(snap_mask_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_tag_q   <= '0;
      pair_q       <= '0;
      pair_sums_q  <= '0;
      pair_mask_q  <= '0;
      pair_count_q <= '0;
    end else begin
      pair_tag_q <= keep_row(snap_tag_q, keep_i);
      if (snap_tag_q.valid) begin
        pair_q       <= pair_d;
        pair_sums_q  <= snap_sums_q;
        pair_mask_q  <= snap_mask_q;
        pair_count_q <= count_d;
      end
    end
  end

  // Active sum, then the row context for the column loop
  row_tag_t                              row_tag_q;
  logic        [NumPhases-1:0][SumW-1:0] row_sums_q;
  phase_mask_t                           row_mask_q;
  logic        [   CountW-1:0]           row_count_q;
  logic        [   TotalW-1:0]           row_total_q;
  logic        [   RecipW-1:0]           row_recip_q;
  column_t                               column_q;
  logic                                  column_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_tag_q     <= '0;
      row_sums_q    <= '0;
      row_mask_q    <= '0;
      row_count_q   <= '0;
      row_total_q   <= '0;
      row_recip_q   <= '0;
      column_q      <= '0;
      column_busy_q <= 1'b0;
    end else begin
      if (pair_tag_q.valid) begin
        row_tag_q     <= pair_tag_q;
        row_sums_q    <= pair_sums_q;
        row_mask_q    <= pair_mask_q;
        row_count_q   <= pair_count_q;
        row_total_q   <= TotalW'(pair_q[0]) + TotalW'(pair_q[1]) + TotalW'(pair_q[2]);
        row_recip_q   <= RecipW'(Reciprocal[pair_count_q]);
        column_q      <= '0;
        column_busy_q <= 1'b1;
      end else begin
        row_tag_q <= keep_row(row_tag_q, keep_i);
        if (column_busy_q) begin
          column_q      <= column_q + ColumnW'(1);
          column_busy_q <= column_q != ColumnW'(NumPhases - 1);
        end
      end
    end
  end

  // Column difference 2 (N * s_j - S) + N, which rounds the error below
  logic        [       SumW-1:0] column_sum;
  logic        [    ScaledW-1:0] scaled;
  logic                          column_on;
  logic signed [      DiffW-1:0] half_count;
  logic signed [      DiffW-1:0] diff_d;
  logic signed [DoubleDiffW-1:0] diff_q;
  logic        [     RecipW-1:0] diff_recip_q;
  column_tag_t                   column_tag;
  column_tag_t                   diff_tag_q;

  assign column_sum = row_sums_q[column_q];
  assign scaled = (row_count_q[2] ? ScaledW'(column_sum) << 2 : '0) +
                  (row_count_q[1] ? ScaledW'(column_sum) << 1 : '0) +
                  (row_count_q[0] ? ScaledW'(column_sum) : '0);
  assign column_on = row_mask_q[column_q];
  assign half_count = DiffW'(row_count_q[CountW-1:1]);
  assign diff_d = column_on ? $signed(
      {1'b0, scaled}
  ) - $signed(
      {1'b0, row_total_q}
  ) + half_count : '0;
  assign column_tag = '{
          valid: column_busy_q && row_tag_q.valid && keep_i[row_tag_q.phase],
          phase: row_tag_q.phase,
          good: row_tag_q.good,
          mask: row_mask_q,
          column: column_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_q       <= '0;
      diff_recip_q <= '0;
      diff_tag_q   <= '0;
    end else begin
      diff_tag_q <= column_tag;
      if (column_tag.valid) begin
        diff_q       <= {diff_d, column_on && row_count_q[0]};
        diff_recip_q <= row_recip_q;
      end
    end
  end

  // Error e_j = floor((2 d_j + N) * R_N / 2^17)
  logic signed [ErrorProductW-1:0] error_product;
  logic                            error_valid;
  column_tag_t                     error_tag1_q;
  column_tag_t                     error_tag2_q;

  qd_mul_2s #(
      .AWidth      (DoubleDiffW),
      .BWidth      (RecipSignedW),
      .ProductWidth(ErrorProductW)
  ) u_error_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (diff_tag_q.valid),
      .a_i      (diff_q),
      .b_i      ($signed({1'b0, diff_recip_q})),
      .valid_o  (error_valid),
      .product_o(error_product)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_tag1_q <= '0;
      error_tag2_q <= '0;
    end else begin
      error_tag1_q <= keep_column(diff_tag_q, keep_i);
      error_tag2_q <= keep_column(error_tag1_q, keep_i);
    end
  end

  // Coefficient selected one clock ahead of its product
  matrix_coef_t coef_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q <= '0;
    end else if (error_tag1_q.valid) begin
      coef_q <= bank_i[error_tag1_q.phase][error_tag1_q.column];
    end
  end

  assign bank_read_o = error_tag1_q.valid;

  // Term M[k][j] * e_j
  logic signed [ ErrW-1:0] error_value;
  logic signed [TermW-1:0] term_q;
  column_tag_t             term_tag_q;

  assign error_value = error_product[ErrShift+:ErrW];

  // The floor drops the fraction bits, and the sign bits above are checked below
  logic unused_error_bits;
  assign unused_error_bits = ^{error_product[ErrShift-1:0], error_product[ErrorProductW-1:ErrShift+ErrW]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_q     <= '0;
      term_tag_q <= '0;
    end else begin
      term_tag_q <= keep_column(error_tag2_q, keep_i);
      if (error_tag2_q.valid) begin
        term_q <= coef_q * error_value;
      end
    end
  end

  // Row sum over the six columns, started at one half for the rounding
  logic signed [RowSumW-1:0] row_sum_q;
  row_tag_t                  sum_tag_q;
  logic                      last_column;

  assign last_column = term_tag_q.column == ColumnW'(NumPhases - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_sum_q <= '0;
      sum_tag_q <= '0;
    end else begin
      sum_tag_q <= '{
          valid: term_tag_q.valid && last_column && keep_i[term_tag_q.phase],
          phase: term_tag_q.phase,
          good: term_tag_q.good,
          mask: term_tag_q.mask
      };
      if (term_tag_q.valid) begin
        row_sum_q <= (term_tag_q.column == '0 ? RowHalf : row_sum_q) + RowSumW'(term_q);
      end
    end
  end

  // Blend the row result with 2^6 times its change since the phase's last written row, which
  // adds the proportional part, and keep the result of each phase's row in flight
  matrix_row_t                 row_value;
  logic signed [   BlendW-1:0] blend_q;
  row_tag_t                    blend_tag_q;
  matrix_row_t [NumPhases-1:0] flight_q;

  assign row_value = row_sum_q[RowShift+:MatrixRowW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blend_q     <= '0;
      blend_tag_q <= '0;
      flight_q    <= '0;
    end else begin
      blend_tag_q <= keep_row(sum_tag_q, keep_i);
      if (sum_tag_q.valid) begin
        blend_q <= BlendW'(row_value) + (BlendW'(row_value) <<< MatrixPropShift) -
            (BlendW'(last_i[sum_tag_q.phase]) <<< MatrixPropShift);
        flight_q[sum_tag_q.phase] <= row_value;
      end
    end
  end

  // Multiply the blend by G
  logic signed [StepProductW-1:0] step_product;
  logic                           step_valid;
  row_tag_t                       step_tag1_q;
  row_tag_t                       step_tag2_q;

  qd_mul_2s #(
      .AWidth      (BlendW),
      .BWidth      (GainSignedW),
      .ProductWidth(StepProductW)
  ) u_step_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (blend_tag_q.valid),
      .a_i      (blend_q),
      .b_i      ($signed({1'b0, gain_i})),
      .valid_o  (step_valid),
      .product_o(step_product)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_tag1_q <= '0;
      step_tag2_q <= '0;
    end else begin
      step_tag1_q <= keep_row(blend_tag_q, keep_i);
      step_tag2_q <= keep_row(step_tag1_q, keep_i);
    end
  end

  // Register the shift less one and its zero flag, so that the decode stays off the shift
  logic [3:0] shift_less_q;
  logic       shift_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_less_q <= '0;
      shift_zero_q <= 1'b1;
    end else begin
      shift_less_q <= shift_i - 4'd1;
      shift_zero_q <= shift_i == '0;
    end
  end

  // Round as floor((floor(P / 2^(sh - 1)) + 1) / 2), which equals floor((P + h) / 2^sh) and
  // leaves an increment in place of the wide rounding add. With sh = 0 the product is doubled.
  logic signed [StepProductW:0] halved_q;
  row_tag_t                     round_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halved_q    <= '0;
      round_tag_q <= '0;
    end else begin
      round_tag_q <= keep_row(step_tag2_q, keep_i);
      if (step_tag2_q.valid) begin
        halved_q <= shift_zero_q ? ((StepProductW + 1)'(step_product) <<< 1) :
            ((StepProductW + 1)'(step_product) >>> shift_less_q);
      end
    end
  end

  // Finish the rounding and saturate to 29 bits ahead of the share multiply. A step this large
  // drives every trim of the set to its limit with or without the saturation, and with one phase
  // the share cancels the step exactly.
  logic signed [  StepProductW:0] halved_up;
  logic signed [StepProductW-1:0] delta;
  logic                           step_over;
  logic signed [    StepSatW-1:0] step_sat_q;
  logic        [      RecipW-1:0] set_recip_q;
  row_tag_t                       delta_tag_q;

  assign halved_up = halved_q + (StepProductW + 1)'(1);
  assign delta = halved_up[StepProductW:1];
  assign step_over = delta[StepProductW-1:StepSatW-1] != {(StepProductW - StepSatW + 1) {
    delta[StepProductW-1]
  }};

  // The increment drops the half bit
  logic unused_half;
  assign unused_half = halved_up[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_sat_q  <= '0;
      set_recip_q <= '0;
      delta_tag_q <= '0;
    end else begin
      delta_tag_q <= keep_row(round_tag_q, keep_i);
      if (round_tag_q.valid) begin
        step_sat_q <= step_over ? {delta[StepProductW-1], {(StepSatW - 1) {~delta[StepProductW-1]}}} :
            delta[StepSatW-1:0];
        set_recip_q <= RecipW'(Reciprocal[CountW'($countones(round_tag_q.mask))]);
      end
    end
  end

  // Trims of the row's set, read once the previous row is written
  logic signed   [           2:0][TrimPairW-1:0] trim_pair_q;
  logic signed   [TrimTotalW-1:0]                trim_total_q;
  matrix_integ_t [ NumPhases-1:0]                trim_masked;

  always_comb begin
    for (int j = 0; j < NumPhases; j++) begin
      trim_masked[j] = step_tag2_q.mask[j] ? $signed(integ_i[j]) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_pair_q  <= '0;
      trim_total_q <= '0;
    end else begin
      if (step_tag2_q.valid) begin
        for (int p = 0; p < 3; p++) begin
          trim_pair_q[p] <= TrimPairW'($signed(trim_masked[2*p])) +
              TrimPairW'($signed(trim_masked[2*p+1]));
        end
      end
      if (round_tag_q.valid) begin
        trim_total_q <= TrimTotalW'($signed(trim_pair_q[0])) +
            TrimTotalW'($signed(trim_pair_q[1])) + TrimTotalW'($signed(trim_pair_q[2]));
      end
    end
  end

  // Mean of the trims, floor(T * R_N / 2^16), and share of the step, floor(p * R_N / 2^16)
  logic signed [ MeanProductW-1:0] mean_product;
  logic                            mean_valid;
  logic signed [        MeanW-1:0] mean;
  logic signed [ShareProductW-1:0] share_product;
  logic                            share_valid;
  logic signed [     StepSatW-1:0] share;

  qd_mul_2s #(
      .AWidth      (TrimTotalW),
      .BWidth      (RecipSignedW),
      .ProductWidth(MeanProductW)
  ) u_mean_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (delta_tag_q.valid),
      .a_i      (trim_total_q),
      .b_i      ($signed({1'b0, set_recip_q})),
      .valid_o  (mean_valid),
      .product_o(mean_product)
  );

  qd_mul_2s #(
      .AWidth      (StepSatW),
      .BWidth      (RecipSignedW),
      .ProductWidth(ShareProductW)
  ) u_share_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (delta_tag_q.valid),
      .a_i      (step_sat_q),
      .b_i      ($signed({1'b0, set_recip_q})),
      .valid_o  (share_valid),
      .product_o(share_product)
  );

  assign mean  = mean_product[MeanShift+:MeanW];
  assign share = share_product[MeanShift+:StepSatW];

  // The floor drops the fraction bits, and the sign bits above are checked below
  logic unused_mean_bits;
  assign unused_mean_bits = ^{
    mean_product[MeanShift-1:0],
    mean_product[MeanProductW-1:MeanShift+MeanW],
    share_product[MeanShift-1:0],
    share_product[ShareProductW-1:MeanShift+StepSatW]
  };

  // Hold the step while the products form
  logic signed [StepSatW-1:0] step_hold1_q;
  logic signed [StepSatW-1:0] step_hold2_q;
  row_tag_t                   hold1_tag_q;
  row_tag_t                   hold2_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_hold1_q <= '0;
      step_hold2_q <= '0;
      hold1_tag_q  <= '0;
      hold2_tag_q  <= '0;
    end else begin
      hold1_tag_q <= keep_row(delta_tag_q, keep_i);
      hold2_tag_q <= keep_row(hold1_tag_q, keep_i);
      if (delta_tag_q.valid) begin
        step_hold1_q <= step_sat_q;
      end
      if (hold1_tag_q.valid) begin
        step_hold2_q <= step_hold1_q;
      end
    end
  end

  // Take the mean out of every trim of the set, give each its share of the step, and take the
  // whole step from the row's own trim
  logic signed [NumPhases-1:0][NewTrimW-1:0] new_trim_q;
  row_tag_t                                  new_trim_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_trim_q     <= '0;
      new_trim_tag_q <= '0;
    end else begin
      new_trim_tag_q <= keep_row(hold2_tag_q, keep_i);
      if (hold2_tag_q.valid) begin
        for (int j = 0; j < NumPhases; j++) begin
          new_trim_q[j] <= NewTrimW'($signed(integ_i[j])) - NewTrimW'(mean) + NewTrimW'(share) -
              (phase_idx_t'(j) == hold2_tag_q.phase ? NewTrimW'(step_hold2_q) : '0);
        end
      end
    end
  end

  // Write back, clamped where the integrators are kept
  if (NewTrimW != MatrixUpdateW) begin : gen_update_width
    $error("row update is %0d bits, the package gives %0d", NewTrimW, MatrixUpdateW);
  end

  always_comb begin
    for (int j = 0; j < NumPhases; j++) begin
      write_update_o[j] = matrix_update_t'(new_trim_q[j]);
    end
  end

  assign done_o       = new_trim_tag_q.valid;
  assign done_phase_o = new_trim_tag_q.phase;
  assign write_o      = new_trim_tag_q.valid && new_trim_tag_q.good && keep_i[new_trim_tag_q.phase];
  assign write_mask_o = new_trim_tag_q.mask;
  assign write_row_o  = flight_q[new_trim_tag_q.phase];

  // Pipeline checks
  `QD_ASSERT_IMPL(
      ErrorFits_A, error_valid && error_tag2_q.valid,
      error_product[ErrorProductW-1:ErrShift+ErrW-1] == '0 || error_product[ErrorProductW-1:ErrShift+ErrW-1] == '1)
  `QD_ASSERT_IMPL(ErrorTagAligned_A, error_tag2_q.valid, error_valid)
  `QD_ASSERT_IMPL(StepTagAligned_A, step_tag2_q.valid, step_valid)
  `QD_ASSERT_IMPL(MeanTagAligned_A, hold2_tag_q.valid, mean_valid && share_valid)
  `QD_ASSERT_IMPL(
      MeanFits_A, mean_valid && hold2_tag_q.valid,
      mean_product[MeanProductW-1:MeanShift+MeanW-1] == '0 || mean_product[MeanProductW-1:MeanShift+MeanW-1] == '1)
  `QD_ASSERT_IMPL(RowInOwnSet_A, new_trim_tag_q.valid, new_trim_tag_q.mask[new_trim_tag_q.phase])
  `QD_ASSERT_IMPL(OneRowPerLoop_A, pair_tag_q.valid,
                  !column_busy_q || column_q == ColumnW'(NumPhases - 1))
  `QD_ASSERT_KNOWN(RowDoneKnown_A, {done_o, write_o})

endmodule
