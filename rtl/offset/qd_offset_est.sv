// Ripple estimate per master period

`include "qd_assert.svh"

module qd_offset_est
  import qd_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  timebase_t                      timebase_i,
    input  cluster_sum_t                   cluster_i,
    output logic           [PeriodIdW-1:0] period_o,
    output offset_result_t                 result_o
);

  localparam int unsigned ValueW = 18;
  localparam int unsigned DiffW = CurrentSumW + 1;
  localparam int unsigned DistW = 13;
  localparam int unsigned SpanW = 11;
  localparam int unsigned MantW = 8;
  localparam int unsigned RecipW = 14;
  localparam int unsigned ProdW = DistW + RecipW;
  localparam int unsigned RatioW = 15;
  localparam int unsigned ScaledW = DiffW + RatioW + 1;
  localparam int unsigned RatioFracW = 12;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned SpanMin = 16;
  localparam int unsigned SpanMax = 2047;
  localparam logic [DistW-1:0] DistMax = '1;
  localparam logic [RatioW-1:0] RatioMax = '1;
  localparam int unsigned NumMant = 1 << (MantW - 1);

  // Pipeline delay from the closing sum to the result
  localparam int unsigned FoldStage = 8;
  localparam int unsigned ResultDelay = EstimateLatency - FoldStage - 3;

  // Period scale table, round(2^15 * 1200 / P) for P = 1136 ... 1263
  localparam int unsigned ScaleW = 16;
  localparam int unsigned ScaleFracW = 15;
  localparam int unsigned ScaleIndexW = 7;
  localparam int unsigned NumScale = 1 << ScaleIndexW;
  localparam int unsigned ScaleFirst = 1136;
  localparam int unsigned NominalPeriod = 1200;

  typedef logic signed [ValueW-1:0] value_t;

  // Reciprocal table, round(2^20 / m) for m = 128 ... 255
  typedef logic [NumMant-1:0][RecipW-1:0] recip_table_t;

  function automatic recip_table_t recip_table();
    recip_table_t table_value;
    for (int i = 0; i < NumMant; i++) begin
      int unsigned mant;
      mant = NumMant + i;
      table_value[i] = RecipW'(((1 << 21) + mant) / (2 * mant));
    end
    return table_value;
  endfunction

  localparam recip_table_t Recip = recip_table();

  typedef logic [NumScale-1:0][ScaleW-1:0] scale_table_t;

  function automatic scale_table_t scale_table();
    scale_table_t table_value;
    for (int i = 0; i < NumScale; i++) begin
      int unsigned length;
      length = ScaleFirst + i;
      table_value[i] = ScaleW'(((NominalPeriod << (ScaleFracW + 1)) + length) / (2 * length));
    end
    return table_value;
  endfunction

  localparam scale_table_t Scale = scale_table();

  // One sum on its way through the pipeline
  typedef struct packed {
    logic                   valid;
    logic                   tainted;
    logic                   run;
    logic [PeriodIdW-1:0]   period;
    period_t                length;
    logic [CurrentSumW-1:0] sum;
  } stage_tag_t;

  // Window start and period count
  qd_time_t                              start_q;
  logic           [       PeriodIdW-1:0] period_q;
  logic           [       PeriodIdW-1:0] period_before_q;
  period_t                               length_q;
  period_t                               length_before_q;

  // Previous sum
  logic                                  prev_valid_q;
  logic                                  prev_clean_after_q;
  logic           [     CurrentSumW-1:0] prev_sum_q;
  qd_fine_time_t                         prev_at_q;
  qd_fine_time_t                         prev_edge_q;

  // Stage 1
  logic           [           TimeW-1:0] since_start;
  logic                                  run_now;
  stage_tag_t                            tag_1q;
  logic           [           TimeW-1:0] span_1q;
  qd_fine_time_t                         left_1q;
  qd_fine_time_t                         right_1q;
  logic signed    [           DiffW-1:0] diff_1q;
  logic           [     CurrentSumW-1:0] prev_sum_1q;

  // Stage 2
  logic           [          ShiftW-1:0] msb;
  logic           [           MantW-1:0] mant;
  logic           [           DistW-1:0] left_dist;
  logic           [           DistW-1:0] right_dist;
  stage_tag_t                            tag_2q;
  logic           [          ShiftW-1:0] msb_2q;
  logic           [           MantW-2:0] mant_2q;
  logic           [           DistW-1:0] left_2q;
  logic           [           DistW-1:0] right_2q;
  logic signed    [           DiffW-1:0] diff_2q;
  logic           [     CurrentSumW-1:0] prev_sum_2q;

  // Stage 3
  stage_tag_t                            tag_3q;
  logic           [          RecipW-1:0] recip_3q;
  logic           [          ShiftW-1:0] msb_3q;
  logic           [           DistW-1:0] left_3q;
  logic           [           DistW-1:0] right_3q;
  logic signed    [           DiffW-1:0] diff_3q;
  logic           [     CurrentSumW-1:0] prev_sum_3q;

  // Stage 4
  stage_tag_t                            tag_4q;
  logic           [           ProdW-1:0] left_prod_4q;
  logic           [           ProdW-1:0] right_prod_4q;
  logic           [          ShiftW-1:0] msb_4q;
  logic signed    [           DiffW-1:0] diff_4q;
  logic           [     CurrentSumW-1:0] prev_sum_4q;

  // Stage 5
  logic           [           ProdW-1:0] left_shifted;
  logic           [           ProdW-1:0] right_shifted;
  stage_tag_t                            tag_5q;
  logic           [          RatioW-1:0] left_ratio_5q;
  logic           [          RatioW-1:0] right_ratio_5q;
  logic signed    [           DiffW-1:0] diff_5q;
  logic           [     CurrentSumW-1:0] prev_sum_5q;

  // Stage 6
  stage_tag_t                            tag_6q;
  logic signed    [         ScaledW-1:0] left_scaled_6q;
  logic signed    [         ScaledW-1:0] right_scaled_6q;
  logic           [     CurrentSumW-1:0] prev_sum_6q;

  // Stage 7
  stage_tag_t                            tag_7q;
  value_t                                left_value_7q;
  value_t                                right_value_7q;

  // Stage 8
  stage_tag_t                            tag_8q;
  value_t                                high_8q;
  value_t                                low_8q;

  // Stage 9, window fold
  value_t                                sum_value;
  value_t                                high_all;
  value_t                                low_all;
  logic                                  has_value;
  logic                                  window_open_q;
  logic           [       PeriodIdW-1:0] window_period_q;
  period_t                               window_length_q;
  logic                                  window_tainted_q;
  logic                                  window_has_q;
  value_t                                window_high_q;
  value_t                                window_low_q;
  logic                                  closing;

  // Close registers and result delay
  logic                                  close_q;
  logic                                  close_clean_q;
  logic           [       PeriodIdW-1:0] close_period_q;
  logic signed    [            ValueW:0] close_span_q;
  period_t                               close_length_q;
  logic                                  scaled_valid_q;
  logic                                  scaled_clean_q;
  logic           [       PeriodIdW-1:0] scaled_period_q;
  logic           [EstimateW+ScaleW-1:0] scaled_q;
  offset_result_t                        result_d;
  offset_result_t [     ResultDelay-1:0] result_pipe_q;

  // Count master periods and note their start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q         <= '0;
      period_q        <= '0;
      period_before_q <= '1;
      length_q        <= period_t'(NominalPeriod);
      length_before_q <= period_t'(NominalPeriod);
    end else if (timebase_i.master_start) begin
      start_q         <= timebase_i.now;
      period_q        <= period_q + PeriodIdW'(1);
      period_before_q <= period_q;
      length_q        <= timebase_i.period;
      length_before_q <= length_q;
    end
  end

  assign period_o = period_q;

  // Mark the fields this unit does not read
  logic unused_inputs;
  assign unused_inputs = ^{timebase_i.master_index, cluster_i.mask, mant[MantW-1]};

  // Stage 1: period of the sum, run distances and difference
  assign since_start = cluster_i.at[FineTimeW-1:FineW] - start_q;
  assign run_now = cluster_i.valid && !cluster_i.tainted && !cluster_i.after_edge &&
      prev_valid_q && prev_clean_after_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q       <= 1'b0;
      prev_clean_after_q <= 1'b0;
      prev_sum_q         <= '0;
      prev_at_q          <= '0;
      prev_edge_q        <= '0;
      tag_1q             <= '0;
      span_1q            <= '0;
      left_1q            <= '0;
      right_1q           <= '0;
      diff_1q            <= '0;
      prev_sum_1q        <= '0;
    end else begin
      if (cluster_i.valid) begin
        prev_valid_q       <= 1'b1;
        prev_clean_after_q <= cluster_i.after_edge && !cluster_i.tainted;
        prev_sum_q         <= cluster_i.sum;
        prev_at_q          <= cluster_i.at;
        prev_edge_q        <= cluster_i.edge_time;
      end
      tag_1q <= '{
          valid: cluster_i.valid,
          tainted: cluster_i.tainted,
          run: run_now,
          period: since_start[TimeW-1] ? period_before_q : period_q,
          length: since_start[TimeW-1] ? length_before_q : length_q,
          sum: cluster_i.sum
      };
      span_1q <= cluster_i.at[FineTimeW-1:FineW] - prev_at_q[FineTimeW-1:FineW];
      left_1q <= prev_at_q - prev_edge_q;
      right_1q <= cluster_i.edge_time - cluster_i.at;
      diff_1q <= DiffW'(cluster_i.sum) - DiffW'(prev_sum_q);
      prev_sum_1q <= prev_sum_q;
    end
  end

  // Stage 2: clamp the distances and normalize the span
  function automatic logic [DistW-1:0] clamp_dist(qd_fine_time_t distance);
    if (distance[FineTimeW-1]) begin
      return '0;
    end
    if (distance[FineTimeW-2:DistW] != '0) begin
      return DistMax;
    end
    return distance[DistW-1:0];
  endfunction

  always_comb begin
    msb = '0;
    for (int b = 0; b < SpanW; b++) begin
      if (span_1q[b]) begin
        msb = ShiftW'(b);
      end
    end
    if (msb >= ShiftW'(MantW - 1)) begin
      mant = MantW'(span_1q[SpanW-1:0] >> (msb - ShiftW'(MantW - 1)));
    end else begin
      mant = MantW'(span_1q[SpanW-1:0] << (ShiftW'(MantW - 1) - msb));
    end
    left_dist  = clamp_dist(left_1q);
    right_dist = clamp_dist(right_1q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_2q      <= '0;
      msb_2q      <= '0;
      mant_2q     <= '0;
      left_2q     <= '0;
      right_2q    <= '0;
      diff_2q     <= '0;
      prev_sum_2q <= '0;
    end else begin
      tag_2q <= '{
          valid: tag_1q.valid,
          tainted: tag_1q.tainted,
          run: tag_1q.run && (span_1q >= TimeW'(SpanMin)) && (span_1q <= TimeW'(SpanMax)),
          period: tag_1q.period,
          length: tag_1q.length,
          sum: tag_1q.sum
      };
      msb_2q <= msb;
      mant_2q <= mant[MantW-2:0];
      left_2q <= left_dist;
      right_2q <= right_dist;
      diff_2q <= diff_1q;
      prev_sum_2q <= prev_sum_1q;
    end
  end

  // Stage 3: reciprocal of the span
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_3q      <= '0;
      recip_3q    <= '0;
      msb_3q      <= '0;
      left_3q     <= '0;
      right_3q    <= '0;
      diff_3q     <= '0;
      prev_sum_3q <= '0;
    end else begin
      tag_3q      <= tag_2q;
      recip_3q    <= Recip[mant_2q];
      msb_3q      <= msb_2q;
      left_3q     <= left_2q;
      right_3q    <= right_2q;
      diff_3q     <= diff_2q;
      prev_sum_3q <= prev_sum_2q;
    end
  end

  // Stage 4: distances times the reciprocal
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_4q        <= '0;
      left_prod_4q  <= '0;
      right_prod_4q <= '0;
      msb_4q        <= '0;
      diff_4q       <= '0;
      prev_sum_4q   <= '0;
    end else begin
      tag_4q        <= tag_3q;
      left_prod_4q  <= left_3q * recip_3q;
      right_prod_4q <= right_3q * recip_3q;
      msb_4q        <= msb_3q;
      diff_4q       <= diff_3q;
      prev_sum_4q   <= prev_sum_3q;
    end
  end

  // Stage 5: ratios with 12 fraction bits
  assign left_shifted  = left_prod_4q >> (msb_4q + ShiftW'(5));
  assign right_shifted = right_prod_4q >> (msb_4q + ShiftW'(5));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_5q         <= '0;
      left_ratio_5q  <= '0;
      right_ratio_5q <= '0;
      diff_5q        <= '0;
      prev_sum_5q    <= '0;
    end else begin
      tag_5q         <= tag_4q;
      left_ratio_5q  <= (left_shifted > ProdW'(RatioMax)) ? RatioMax : left_shifted[RatioW-1:0];
      right_ratio_5q <= (right_shifted > ProdW'(RatioMax)) ? RatioMax : right_shifted[RatioW-1:0];
      diff_5q        <= diff_4q;
      prev_sum_5q    <= prev_sum_4q;
    end
  end

  // Stage 6: difference times the ratios
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_6q          <= '0;
      left_scaled_6q  <= '0;
      right_scaled_6q <= '0;
      prev_sum_6q     <= '0;
    end else begin
      tag_6q          <= tag_5q;
      left_scaled_6q  <= ScaledW'(diff_5q) * $signed({1'b0, left_ratio_5q});
      right_scaled_6q <= ScaledW'(diff_5q) * $signed({1'b0, right_ratio_5q});
      prev_sum_6q     <= prev_sum_5q;
    end
  end

  // Stage 7: values at the bounding edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_7q         <= '0;
      left_value_7q  <= '0;
      right_value_7q <= '0;
    end else begin
      tag_7q <= tag_6q;
      left_value_7q <= value_t'(prev_sum_6q) - value_t'(left_scaled_6q >>> RatioFracW);
      right_value_7q <= value_t'(tag_6q.sum) + value_t'(right_scaled_6q >>> RatioFracW);
    end
  end

  // Stage 8: highest and lowest of the run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_8q  <= '0;
      high_8q <= '0;
      low_8q  <= '0;
    end else begin
      tag_8q  <= tag_7q;
      high_8q <= (left_value_7q > right_value_7q) ? left_value_7q : right_value_7q;
      low_8q  <= (left_value_7q < right_value_7q) ? left_value_7q : right_value_7q;
    end
  end

  // Stage 9: fold into the window of the sum's period
  always_comb begin
    sum_value = value_t'(tag_8q.sum);
    has_value = tag_8q.valid && !tag_8q.tainted;
    high_all  = sum_value;
    low_all   = sum_value;
    if (tag_8q.run && (high_8q > sum_value)) begin
      high_all = high_8q;
    end
    if (tag_8q.run && (low_8q < sum_value)) begin
      low_all = low_8q;
    end
    closing = tag_8q.valid && window_open_q && (tag_8q.period != window_period_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_open_q    <= 1'b0;
      window_period_q  <= '0;
      window_length_q  <= '0;
      window_tainted_q <= 1'b0;
      window_has_q     <= 1'b0;
      window_high_q    <= '0;
      window_low_q     <= '0;
      close_q          <= 1'b0;
      close_clean_q    <= 1'b0;
      close_period_q   <= '0;
      close_span_q     <= '0;
      close_length_q   <= '0;
    end else begin
      close_q <= closing;
      close_clean_q  <= !window_tainted_q && window_has_q &&
          (tag_8q.period == window_period_q + PeriodIdW'(1));
      close_period_q <= window_period_q;
      close_span_q <= (ValueW + 1)'(window_high_q) - (ValueW + 1)'(window_low_q);
      close_length_q <= window_length_q;
      if (tag_8q.valid) begin
        if (!window_open_q || closing) begin
          window_open_q    <= 1'b1;
          window_period_q  <= tag_8q.period;
          window_length_q  <= tag_8q.length;
          window_tainted_q <= tag_8q.tainted;
          window_has_q     <= has_value;
          window_high_q    <= high_all;
          window_low_q     <= low_all;
        end else begin
          window_tainted_q <= window_tainted_q || tag_8q.tainted;
          if (has_value) begin
            window_has_q <= 1'b1;
            if (!window_has_q || (high_all > window_high_q)) begin
              window_high_q <= high_all;
            end
            if (!window_has_q || (low_all < window_low_q)) begin
              window_low_q <= low_all;
            end
          end
        end
      end
    end
  end

  // Scale the span to the nominal period
  logic [  EstimateW-1:0] span_saturated;
  logic [ScaleIndexW-1:0] scale_index;

  always_comb begin
    if (close_span_q > (ValueW + 1)'(EstimateMax)) begin
      span_saturated = EstimateMax;
    end else begin
      span_saturated = close_span_q[EstimateW-1:0];
    end
    if (close_length_q < period_t'(ScaleFirst)) begin
      scale_index = '0;
    end else if (close_length_q >= period_t'(ScaleFirst + NumScale)) begin
      scale_index = '1;
    end else begin
      scale_index = ScaleIndexW'(close_length_q - period_t'(ScaleFirst));
    end
  end

  // Look up the factor a clock ahead of the multiply
  logic                 factor_valid_q;
  logic                 factor_clean_q;
  logic [PeriodIdW-1:0] factor_period_q;
  logic [EstimateW-1:0] factor_span_q;
  logic [   ScaleW-1:0] factor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      factor_valid_q  <= 1'b0;
      factor_clean_q  <= 1'b0;
      factor_period_q <= '0;
      factor_span_q   <= '0;
      factor_q        <= '0;
    end else begin
      factor_valid_q  <= close_q;
      factor_clean_q  <= close_clean_q;
      factor_period_q <= close_period_q;
      factor_span_q   <= span_saturated;
      factor_q        <= Scale[scale_index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_valid_q  <= 1'b0;
      scaled_clean_q  <= 1'b0;
      scaled_period_q <= '0;
      scaled_q        <= '0;
    end else begin
      scaled_valid_q  <= factor_valid_q;
      scaled_clean_q  <= factor_clean_q;
      scaled_period_q <= factor_period_q;
      scaled_q        <= factor_span_q * factor_q;
    end
  end

  // Saturate the scaled estimate and delay it to its documented clock
  logic [EstimateW+ScaleW-1:0] scaled_whole;
  logic                        unused_fraction;

  assign scaled_whole = scaled_q >> ScaleFracW;
  assign unused_fraction = ^scaled_q[ScaleFracW-1:0];

  always_comb begin
    result_d.valid  = scaled_valid_q;
    result_d.clean  = scaled_clean_q;
    result_d.period = scaled_period_q;
    if (scaled_whole > (EstimateW + ScaleW)'(EstimateMax)) begin
      result_d.estimate = EstimateMax;
    end else begin
      result_d.estimate = scaled_whole[EstimateW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_pipe_q <= '0;
    end else begin
      result_pipe_q[0] <= result_d;
      for (int i = 1; i < ResultDelay; i++) begin
        result_pipe_q[i] <= result_pipe_q[i-1];
      end
    end
  end

  assign result_o = result_pipe_q[ResultDelay-1];

  `QD_ASSERT(SpanPositive_A, !(close_q && (close_span_q < 0)))
  `QD_ASSERT_KNOWN(ResultKnown_A, result_o.valid)

endmodule
