// Vout stuck and taint-run checks

`include "qd_assert.svh"

module qd_sample_vcheck
  import qd_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  vout_code_t        code_i,
    input  logic              tainted_i,
    input  logic              unaligned_i,
    input  logic              missing_i,
    input  logic              duty_valid_i,
    input  logic              duty_preload_i,
    input  duty_t             duty_i,
    input  logic       [ 7:0] rail_run_i,
    input  logic       [11:0] stuck_span_i,
    input  logic       [ 3:0] stuck_run_i,
    input  ref_t              vref_i,
    input  logic       [ 7:0] stuck_margin_i,
    input  logic       [ 3:0] taint_warn_run_i,
    output logic              stuck_o,
    output logic              taint_run_o
);

  // The flags change in clock 2 of a sample and reach the output with the clean sample.
  localparam int unsigned AlignDelay = SampleLatency - 2;
  localparam int unsigned RailW = 8;
  localparam int unsigned TaintW = 5;
  localparam logic [VoutCodeW-1:0] CodeMax = '1;
  localparam int unsigned BoundW = RefW + 1;
  localparam int unsigned HoldW = 7;
  localparam int unsigned HoldUnitShift = 3;

  logic                        clean;
  logic                        tainted;
  logic                        changed;
  logic                        away;
  logic       [    BoundW-1:0] code_scaled;
  logic       [    BoundW-1:0] margin_scaled;
  logic       [    BoundW-1:0] bound_low_q;
  logic       [    BoundW-1:0] bound_high_q;
  duty_t                       fold_min;
  duty_t                       fold_max;
  duty_t                       restart_min;
  duty_t                       restart_max;
  duty_t                       fold_start;
  duty_t                       restart_start;
  duty_t                       rise;
  duty_t                       fall;
  logic       [     HoldW-1:0] hold_needed;
  logic                        hold_reached;
  logic                        travelled;

  logic       [     RailW-1:0] rail_count_q;
  logic                        rail_flag_q;
  duty_t                       duty_last_q;
  logic                        duty_seen_q;
  logic                        track_q;
  logic                        fold_valid;
  logic                        restart_valid;
  duty_t                       duty_min_q;
  duty_t                       duty_max_q;
  duty_t                       duty_start_q;
  logic       [     HoldW-1:0] hold_count_q;
  vout_code_t                  code_last_q;
  logic                        code_seen_q;
  logic                        span_flag_q;
  logic       [    TaintW-1:0] taint_count_q;
  logic                        taint_flag_q;
  logic       [AlignDelay-1:0] stuck_delay_q;
  logic       [AlignDelay-1:0] taint_delay_q;

  assign clean = valid_i && !missing_i && !tainted_i;
  // Leave the taint run alone on a grid that has not yet seen every running channel
  assign tainted = valid_i && !missing_i && tainted_i && !unaligned_i;
  assign changed = !code_seen_q || (code_i != code_last_q);

  // Bound the regulated band around the reference
  assign margin_scaled = {{(BoundW - 16) {1'b0}}, stuck_margin_i, 8'h00};
  assign code_scaled = {{(BoundW - VoutCodeW - 8) {1'b0}}, code_i, 8'h00};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_low_q  <= '0;
      bound_high_q <= '0;
    end else begin
      bound_low_q  <= ({1'b0, vref_i} > margin_scaled) ? ({1'b0, vref_i} - margin_scaled) : '0;
      bound_high_q <= {1'b0, vref_i} + margin_scaled;
    end
  end

  assign away = (code_scaled < bound_low_q) || (code_scaled > bound_high_q);

  // Fold the duty words of this clock
  always_comb begin
    fold_valid  = track_q;
    fold_min    = duty_min_q;
    fold_max    = duty_max_q;
    fold_start  = duty_start_q;
    restart_valid = duty_seen_q;
    restart_min = duty_last_q;
    restart_max = duty_last_q;
    restart_start = duty_last_q;
    if (duty_valid_i) begin
      fold_valid    = 1'b1;
      fold_min      = (!track_q || (duty_i < duty_min_q)) ? duty_i : duty_min_q;
      fold_max      = (!track_q || (duty_i > duty_max_q)) ? duty_i : duty_max_q;
      fold_start    = track_q ? duty_start_q : duty_i;
      restart_valid = 1'b1;
      restart_min   = (!duty_seen_q || (duty_i < duty_last_q)) ? duty_i : duty_last_q;
      restart_max   = (!duty_seen_q || (duty_i > duty_last_q)) ? duty_i : duty_last_q;
      restart_start = duty_seen_q ? duty_last_q : duty_i;
    end

    // A preload moves u without any loop activity, so its first word starts the span afresh
    if (duty_valid_i && duty_preload_i) begin
      fold_min      = duty_i;
      fold_max      = duty_i;
      fold_start    = duty_i;
      restart_min   = duty_i;
      restart_max   = duty_i;
      restart_start = duty_i;
    end
  end

  // Measure the travel of u from its start in each direction
  assign rise = duty_max_q - duty_start_q;
  assign fall = duty_start_q - duty_min_q;
  assign travelled = (stuck_span_i != '0) &&
      ((rise > {4'b0000, stuck_span_i}) || (fall > {4'b0000, stuck_span_i}));

  // Count the held code in units of eight clean samples
  assign hold_needed = {stuck_run_i, {HoldUnitShift{1'b0}}};
  assign hold_reached = ({1'b0, hold_count_q} + (HoldW + 1)'(1)) >= {1'b0, hold_needed};

  // Track the duty span since the code last changed or sat in the band
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      duty_seen_q  <= 1'b0;
      duty_last_q  <= '0;
      track_q      <= 1'b0;
      duty_min_q   <= '0;
      duty_max_q   <= '0;
      duty_start_q <= '0;
      hold_count_q <= '0;
      code_last_q  <= '0;
      code_seen_q  <= 1'b0;
      span_flag_q  <= 1'b0;
    end else begin
      if (duty_valid_i) begin
        duty_seen_q <= 1'b1;
        duty_last_q <= duty_i;
      end
      if (clean && (changed || !away)) begin
        track_q      <= restart_valid;
        duty_min_q   <= restart_min;
        duty_max_q   <= restart_max;
        duty_start_q <= restart_start;
        hold_count_q <= '0;
        code_last_q  <= code_i;
        code_seen_q  <= 1'b1;
        span_flag_q  <= 1'b0;
      end else begin
        track_q    <= fold_valid;
        duty_min_q <= fold_min;
        duty_max_q <= fold_max;
        duty_start_q <= fold_start;
        if (clean) begin
          if (hold_count_q != '1) begin
            hold_count_q <= hold_count_q + HoldW'(1);
          end
          span_flag_q <= span_flag_q || (track_q && travelled && hold_reached);
        end
      end
    end
  end

  // Count rail codes and tainted samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_count_q  <= '0;
      rail_flag_q   <= 1'b0;
      taint_count_q <= '0;
      taint_flag_q  <= 1'b0;
    end else begin
      if (clean) begin
        if ((code_i == '0) || (code_i == CodeMax)) begin
          if (rail_count_q != '1) begin
            rail_count_q <= rail_count_q + RailW'(1);
          end
          rail_flag_q <= (rail_run_i != '0) && ((rail_count_q + 9'd1) >= {1'b0, rail_run_i});
        end else begin
          rail_count_q <= '0;
          rail_flag_q  <= 1'b0;
        end
        taint_count_q <= '0;
        taint_flag_q  <= 1'b0;
      end else if (tainted) begin
        if (taint_count_q != TaintW'(16)) begin
          taint_count_q <= taint_count_q + TaintW'(1);
        end
        taint_flag_q <= (taint_count_q + TaintW'(1)) > {1'b0, taint_warn_run_i};
      end
    end
  end

  // Align with the clean sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stuck_delay_q <= '0;
      taint_delay_q <= '0;
    end else begin
      stuck_delay_q <= {stuck_delay_q[AlignDelay-2:0], rail_flag_q || span_flag_q};
      taint_delay_q <= {taint_delay_q[AlignDelay-2:0], taint_flag_q};
    end
  end

  assign stuck_o     = stuck_delay_q[AlignDelay-1];
  assign taint_run_o = taint_delay_q[AlignDelay-1];

  `QD_ASSERT_KNOWN(StuckKnown_A, stuck_o)
  `QD_COVER(UnalignedTaint_C, valid_i && !missing_i && tainted_i && unaligned_i)
  `QD_ASSERT(SpanStartInside_A,
             !track_q || ((duty_min_q <= duty_start_q) && (duty_start_q <= duty_max_q)))

endmodule
