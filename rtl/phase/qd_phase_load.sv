// Cluster total of the active phases

`include "qd_assert.svh"

module qd_phase_load
  import qd_pkg::*;
#(
    parameter int unsigned IphZero = 512
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  phase_mask_t  active_i,
    input  phase_mask_t  current_valid_i,
    input  cluster_sum_t cluster_i,
    output phase_total_t total_o
);

  localparam int unsigned TotalW = PhaseTotalW;
  localparam int unsigned ClusterW = CurrentSumW + 1;
  localparam int unsigned PairW = ClusterW + 1;
  localparam int unsigned SpanW = 12;
  localparam int unsigned SpanMin = 16;
  localparam int unsigned AreaW = PairW + SpanW;
  localparam int unsigned ShiftW = 3;
  localparam int unsigned MantW = 9;
  localparam int unsigned IndexW = MantW;
  localparam int unsigned RecipW = 16;
  localparam int unsigned RecipShift = 23;
  localparam int unsigned ProductW = AreaW + RecipW + 1;
  localparam int unsigned RoundShift = 19;
  localparam int unsigned NumRecip = (1 << (MantW - 1)) + 1;

  // Reciprocal of the rounded span mantissa, round(2^23 / m) for m = 256 ... 512
  typedef logic [NumRecip-1:0][RecipW-1:0] span_recip_table_t;

  function automatic span_recip_table_t span_recip_table();
    span_recip_table_t table_value;
    for (int i = 0; i < NumRecip; i++) begin
      table_value[i] = RecipW'(reciprocal(NumRecip - 1 + i, RecipShift));
    end
    return table_value;
  endfunction

  localparam span_recip_table_t SpanRecip = span_recip_table();

  // Classify the cluster sample
  phase_mask_t                first_active;
  logic                       cluster_clean;
  logic        [ClusterW-1:0] cluster_zero;
  logic signed [ClusterW-1:0] cluster_value;

  assign first_active  = active_i & (~active_i + phase_mask_t'(1));
  assign cluster_clean = !cluster_i.tainted && cluster_i.mask == active_i;
  assign cluster_zero  = ClusterW'(IphZero * $countones(cluster_i.mask));
  assign cluster_value = $signed({1'b0, cluster_i.sum}) - $signed(cluster_zero);

  // Register every cluster sample with its request clock
  logic                       idle_full;
  logic        [   SpanW-1:0] idle_count_q;
  logic                       sample_q;
  logic                       sample_clean_q;
  logic                       sample_close_q;
  logic                       sample_idle_q;
  logic signed [ClusterW-1:0] sample_value_q;
  qd_time_t                   sample_time_q;
  phase_mask_t                window_mask_q;

  // Mark a sample that follows 4095 clocks without one, as its request time can have wrapped
  assign idle_full = idle_count_q == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_count_q   <= '0;
      sample_q       <= 1'b0;
      sample_clean_q <= 1'b0;
      sample_close_q <= 1'b0;
      sample_idle_q  <= 1'b0;
      sample_value_q <= '0;
      sample_time_q  <= '0;
      window_mask_q  <= '0;
    end else begin
      if (cluster_i.valid) begin
        idle_count_q <= '0;
      end else if (!idle_full) begin
        idle_count_q <= idle_count_q + SpanW'(1);
      end
      sample_q <= cluster_i.valid;
      sample_clean_q <= cluster_clean;
      sample_close_q <= cluster_i.valid && !cluster_i.after_edge &&
          (current_valid_i & first_active) != '0;
      sample_idle_q <= idle_full;
      sample_value_q <= cluster_value;
      sample_time_q <= cluster_i.at[FineTimeW-1:FineW];
      window_mask_q <= active_i;
    end
  end

  // Form the trapezoid of each sample with the one before it
  logic signed [ClusterW-1:0] last_value_q;
  qd_time_t                   last_time_q;
  qd_time_t                   gap;
  logic        [     SpanW:0] span_next;
  logic                       gap_ok;
  logic                       span_ok;
  logic                       window_stale;
  logic                       window_keep;
  logic                       window_clean_q;
  logic        [   SpanW-1:0] span_q;
  logic                       segment_q;
  logic                       segment_close_q;
  logic                       segment_keep_q;
  logic signed [   PairW-1:0] segment_pair_q;
  logic        [   SpanW-1:0] segment_gap_q;
  logic        [   SpanW-1:0] segment_span_q;

  assign gap = sample_time_q - last_time_q;
  assign gap_ok = gap[TimeW-1:SpanW] == '0 && !sample_idle_q;
  assign span_next = {1'b0, span_q} + (SpanW + 1)'(gap[SpanW-1:0]);
  assign span_ok = !span_next[SpanW];

  // A window that sees a change of the active mask is spoiled, and so is the first one after reset
  assign window_stale = active_i != window_mask_q;
  assign window_keep = window_clean_q && !window_stale &&
      (!sample_q || (sample_clean_q && gap_ok && span_ok));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_value_q    <= '0;
      last_time_q     <= '0;
      window_clean_q  <= 1'b0;
      span_q          <= '0;
      segment_q       <= 1'b0;
      segment_close_q <= 1'b0;
      segment_keep_q  <= 1'b0;
      segment_pair_q  <= '0;
      segment_gap_q   <= '0;
      segment_span_q  <= '0;
    end else begin
      segment_q       <= sample_q;
      segment_close_q <= sample_q && sample_close_q;
      segment_keep_q  <= window_keep && span_next >= (SpanW + 1)'(SpanMin);
      if (sample_q) begin
        last_value_q   <= sample_value_q;
        last_time_q    <= sample_time_q;
        segment_pair_q <= PairW'(sample_value_q) + PairW'(last_value_q);
        segment_gap_q  <= gap[SpanW-1:0];
        segment_span_q <= span_next[SpanW-1:0];
      end
      if (sample_q && sample_close_q) begin
        window_clean_q <= sample_clean_q && !window_stale;
        span_q         <= '0;
      end else begin
        window_clean_q <= window_keep;
        if (sample_q) begin
          span_q <= span_next[SpanW-1:0];
        end
      end
    end
  end

  // Weigh each trapezoid by its gap
  logic                                   weighted_valid;
  logic signed [PairW+SpanW:0]            weighted_product;
  logic        [          1:0]            weighted_close_q;
  logic        [          1:0]            weighted_keep_q;
  logic        [          1:0][SpanW-1:0] weighted_span_q;

  qd_mul_2s #(
      .AWidth(PairW),
      .BWidth(SpanW + 1)
  ) u_gap_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (segment_q),
      .a_i      (segment_pair_q),
      .b_i      ($signed({1'b0, segment_gap_q})),
      .valid_o  (weighted_valid),
      .product_o(weighted_product)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weighted_close_q <= '0;
      weighted_keep_q  <= '0;
      weighted_span_q  <= '0;
    end else begin
      weighted_close_q   <= {weighted_close_q[0], segment_close_q};
      weighted_keep_q    <= {weighted_keep_q[0], segment_keep_q};
      weighted_span_q[0] <= segment_span_q;
      weighted_span_q[1] <= weighted_span_q[0];
    end
  end

  // Sum the window and close it with the peak sample of the lowest active phase
  logic signed [AreaW-1:0] area_q;
  logic signed [AreaW-1:0] area_next;
  logic                    closed_q;
  logic signed [AreaW-1:0] closed_area_q;
  logic        [SpanW-1:0] closed_span_q;

  assign area_next = area_q + AreaW'(weighted_product);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      area_q        <= '0;
      closed_q      <= 1'b0;
      closed_area_q <= '0;
      closed_span_q <= '0;
    end else begin
      closed_q <= weighted_valid && weighted_close_q[1] && weighted_keep_q[1];
      if (weighted_valid && weighted_close_q[1]) begin
        area_q        <= '0;
        closed_area_q <= area_next;
        closed_span_q <= weighted_span_q[1];
      end else if (weighted_valid) begin
        area_q <= area_next;
      end
    end
  end

  // Normalize the span and round it to a mantissa of nine bits
  logic [ShiftW-1:0] span_msb;
  logic [ SpanW-1:0] span_normal;
  logic [  IndexW:0] span_mant;

  always_comb begin
    span_msb = '0;
    for (int b = 4; b < SpanW; b++) begin
      if (closed_span_q[b]) begin
        span_msb = ShiftW'(b - 4);
      end
    end
    span_normal = closed_span_q << (ShiftW'(SpanW - 5) - span_msb);
    span_mant   = (IndexW + 1)'(({1'b0, span_normal} + (SpanW + 1)'(4)) >> 3);
  end

  logic                     scale_q;
  logic signed [ AreaW-1:0] scale_area_q;
  logic        [ShiftW-1:0] scale_shift_q;
  logic        [IndexW-1:0] scale_index_q;
  logic                     recip_q;
  logic signed [ AreaW-1:0] recip_area_q;
  logic        [ShiftW-1:0] recip_shift_q;
  logic        [RecipW-1:0] recip_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_q       <= 1'b0;
      scale_area_q  <= '0;
      scale_shift_q <= '0;
      scale_index_q <= '0;
      recip_q       <= 1'b0;
      recip_area_q  <= '0;
      recip_shift_q <= '0;
      recip_value_q <= '0;
    end else begin
      scale_q <= closed_q;
      recip_q <= scale_q;
      if (closed_q) begin
        scale_area_q  <= closed_area_q;
        scale_shift_q <= span_msb;
        scale_index_q <= IndexW'(span_mant - (IndexW + 1)'(NumRecip - 1));
      end
      if (scale_q) begin
        recip_area_q  <= scale_area_q;
        recip_shift_q <= scale_shift_q;
        recip_value_q <= SpanRecip[scale_index_q];
      end
    end
  end

  // Scale the window sum by the reciprocal of its span
  logic                                    product_valid;
  logic signed  [ProductW-1:0]             window_product;
  logic         [         1:0][ShiftW-1:0] product_shift_q;
  logic                                    shifted_q;
  logic signed  [ProductW-1:0]             shifted_value_q;
  logic signed  [ProductW-1:0]             window_mean;
  phase_total_t                            mean_total;
  logic signed  [  TotalW-1:0]             cluster_total_q;

  qd_mul_2s #(
      .AWidth(AreaW),
      .BWidth(RecipW + 1)
  ) u_span_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (recip_q),
      .a_i      (recip_area_q),
      .b_i      ($signed({1'b0, recip_value_q})),
      .valid_o  (product_valid),
      .product_o(window_product)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_shift_q <= '0;
      shifted_q       <= 1'b0;
      shifted_value_q <= '0;
    end else begin
      product_shift_q[0] <= recip_shift_q;
      product_shift_q[1] <= product_shift_q[0];
      shifted_q          <= product_valid;
      if (product_valid) begin
        shifted_value_q <= window_product >>> product_shift_q[1];
      end
    end
  end

  // Round to half codes and saturate
  assign window_mean = (shifted_value_q + ProductW'(2 ** (RoundShift - 1))) >>> RoundShift;
  assign mean_total  = phase_total_t'(sat_signed(sat_value_t'(window_mean), TotalW));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cluster_total_q <= '0;
    end else if (shifted_q) begin
      cluster_total_q <= mean_total;
    end
  end

  assign total_o = cluster_total_q;

  logic unused_window;
  assign unused_window = ^{cluster_i.at[FineW-1:0], cluster_i.edge_time, weighted_product[PairW+SpanW]};

  // Properties
  `QD_ASSERT_IMPL(LoadClosedSpan_A, closed_q, closed_span_q >= SpanW'(SpanMin))
  `QD_ASSERT_IMPL(
      LoadMantissa_A, closed_q,
      span_mant >= (IndexW + 1)'(NumRecip - 1) && span_mant <= (IndexW + 1)'(2 * (NumRecip - 1)))
  `QD_ASSERT_IMPL(LoadAfterWindow_A, total_o != $past(total_o), $past(closed_q, 6))
  `QD_ASSERT_KNOWN(LoadKnown_A, total_o)

endmodule
