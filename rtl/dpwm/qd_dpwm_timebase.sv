// DPWM master timebase and dither

`include "qd_assert.svh"

module qd_dpwm_timebase
  import qd_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  period_t         period_i,
    input  logic            dither_en_i,
    input  logic      [5:0] dither_amp_i,
    input  logic      [5:0] dither_step_i,
    output timebase_t       timebase_o,
    output qd_time_t        now_next_o,
    output logic            wrap_o,
    output logic            plan_o,
    output logic            plan_ready_o,
    output period_t         plan_period_o,
    output period_t         plan_period_cur_o,
    output logic            plan_setting_changed_o,
    output qd_time_t        plan_master_o
);

  localparam int unsigned CountW = PeriodW;
  localparam int unsigned DitherW = 7;
  localparam int unsigned DitherSumW = 8;
  localparam int unsigned PeriodSumW = PeriodW + 2;
  localparam logic [CountW-1:0] PlanCount = CountW'(2);
  localparam period_t PeriodAfterReset = period_t'(PeriodNominal);

  typedef logic signed [DitherW-1:0] dither_t;
  typedef logic signed [DitherSumW-1:0] dither_sum_t;
  typedef logic signed [PeriodSumW-1:0] period_sum_t;

  localparam dither_t DitherLimit = dither_t'(DitherMax);

  // Counters
  qd_time_t                 now_q;
  qd_time_t                 now_next_q;
  logic        [CountW-1:0] count_q;
  logic        [CountW-1:0] count_d;
  logic                     wrap;
  period_t                  period_q;
  period_t                  period_next_q;
  logic                     master_start_q;
  logic        [       3:0] master_index_q;
  qd_time_t                 master_abs_q;

  // Plan pipeline
  logic                     plan_q;
  logic                     dither_step_q;
  logic                     period_step_q;
  logic                     plan_ready_q;
  period_t                  cfg_period_q;
  logic                     cfg_period_changed_q;
  logic                     cfg_dither_en_q;
  dither_t                  cfg_amp_q;
  dither_t                  cfg_step_q;
  dither_t                  dither_q;
  logic                     dither_down_q;
  dither_t                  dither_d;
  logic                     dither_down_d;
  dither_sum_t              dither_up_sum;
  dither_sum_t              dither_down_sum;
  dither_sum_t              dither_amp_pos;
  dither_sum_t              dither_amp_neg;
  period_sum_t              period_sum;
  period_t                  period_planned;
  qd_time_t                 plan_master_q;

  // Count the master period
  assign wrap = (count_q == period_q - period_t'(1));
  assign count_d = wrap ? '0 : count_q + CountW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q          <= '0;
      now_next_q     <= qd_time_t'(1);
      count_q        <= CountW'(PeriodNominal - 1);
      period_q       <= PeriodAfterReset;
      master_start_q <= 1'b0;
      master_index_q <= '1;
      master_abs_q   <= '0;
    end else begin
      now_q          <= now_next_q;
      now_next_q     <= now_next_q + qd_time_t'(1);
      count_q        <= count_d;
      master_start_q <= wrap;
      if (wrap) begin
        period_q       <= period_next_q;
        master_index_q <= master_index_q + 4'd1;
        master_abs_q   <= now_next_q;
      end
    end
  end

  // Sample the plan inputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_q               <= 1'b0;
      dither_step_q        <= 1'b0;
      period_step_q        <= 1'b0;
      plan_ready_q         <= 1'b0;
      cfg_period_q         <= '0;
      cfg_period_changed_q <= 1'b0;
      cfg_dither_en_q      <= 1'b0;
      cfg_amp_q            <= '0;
      cfg_step_q           <= '0;
      plan_master_q        <= '0;
    end else begin
      plan_q        <= (count_d == PlanCount);
      dither_step_q <= plan_q;
      period_step_q <= dither_step_q;
      plan_ready_q  <= period_step_q;
      if (plan_q) begin
        cfg_period_q <= period_i;
        cfg_period_changed_q <= (period_i != cfg_period_q);
        cfg_dither_en_q <= dither_en_i;
        cfg_amp_q       <= (dither_t'({1'b0, dither_amp_i}) > DitherLimit) ? DitherLimit :
            dither_t'({1'b0, dither_amp_i});
        cfg_step_q <= dither_t'({1'b0, dither_step_i});
      end
      if (dither_step_q) begin
        plan_master_q <= master_abs_q + qd_time_t'(period_q);
      end
    end
  end

  // Move the dither triangle
  assign dither_up_sum   = dither_sum_t'(dither_q) + dither_sum_t'(cfg_step_q);
  assign dither_down_sum = dither_sum_t'(dither_q) - dither_sum_t'(cfg_step_q);
  assign dither_amp_pos  = dither_sum_t'(cfg_amp_q);
  assign dither_amp_neg  = -dither_sum_t'(cfg_amp_q);

  always_comb begin
    dither_d      = dither_q;
    dither_down_d = dither_down_q;
    if (!cfg_dither_en_q) begin
      dither_d      = '0;
      dither_down_d = 1'b0;
    end else if (!dither_down_q) begin
      if (dither_up_sum >= dither_amp_pos) begin
        dither_d      = cfg_amp_q;
        dither_down_d = 1'b1;
      end else if (dither_up_sum < dither_amp_neg) begin
        dither_d = -cfg_amp_q;
      end else begin
        dither_d = dither_t'(dither_up_sum);
      end
    end else begin
      if (dither_down_sum <= dither_amp_neg) begin
        dither_d      = -cfg_amp_q;
        dither_down_d = 1'b0;
      end else if (dither_down_sum > dither_amp_pos) begin
        dither_d = cfg_amp_q;
      end else begin
        dither_d = dither_t'(dither_down_sum);
      end
    end
  end

  // Clamp the planned period
  assign period_sum = period_sum_t'({1'b0, cfg_period_q}) + period_sum_t'(dither_q);

  always_comb begin
    if (period_sum < period_sum_t'(PeriodMin)) begin
      period_planned = period_t'(PeriodMin);
    end else if (period_sum > period_sum_t'(PeriodMax)) begin
      period_planned = period_t'(PeriodMax);
    end else begin
      period_planned = period_t'(period_sum);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dither_q      <= '0;
      dither_down_q <= 1'b0;
      period_next_q <= PeriodAfterReset;
    end else begin
      if (dither_step_q) begin
        dither_q      <= dither_d;
        dither_down_q <= dither_down_d;
      end
      if (period_step_q) begin
        period_next_q <= period_planned;
      end
    end
  end

  // Drive the outputs
  assign timebase_o.now          = now_q;
  assign timebase_o.master_start = master_start_q;
  assign timebase_o.period       = period_q;
  assign timebase_o.master_index = master_index_q;
  assign now_next_o              = now_next_q;
  assign wrap_o                  = wrap;
  assign plan_o                  = plan_q;
  assign plan_ready_o            = plan_ready_q;
  assign plan_period_o           = period_next_q;
  assign plan_period_cur_o       = period_q;
  assign plan_setting_changed_o  = cfg_period_changed_q;
  assign plan_master_o           = plan_master_q;

  // Timebase checks
  `QD_ASSERT(TimebaseNowNext_A, now_next_q == now_q + qd_time_t'(1))
  `QD_ASSERT(TimebaseCountRange_A, count_q < period_q)
  `QD_ASSERT(TimebasePeriodRange_A, period_next_q >= period_t'(PeriodMin))
  `QD_ASSERT(TimebaseDitherRange_A,
             (dither_q <= dither_t'(DitherMax)) && (dither_q >= -dither_t'(DitherMax)))
  `QD_ASSERT_NEXT(TimebaseMasterAbs_A, wrap, master_abs_q == now_q)
  `QD_ASSERT(TimebasePlanBeforeWrap_A,
             !(wrap && (plan_q || dither_step_q || period_step_q || plan_ready_q)))

endmodule
