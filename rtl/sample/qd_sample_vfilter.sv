// Vout median, slew and predictor

`include "qd_assert.svh"

module qd_sample_vfilter
  import qd_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         valid_i,
    input  vout_code_t                   code_i,
    input  tag_t                         tag_i,
    input  logic                         tainted_i,
    input  logic                         missing_i,
    input  phase_mask_t                  active_i,
    input  logic                         point_drop_i,
    input  logic                         busy_i,
    input  logic         [VoutCodeW-1:0] slew_limit_i,
    input  logic         [          3:0] escape_run_i,
    output vout_sample_t                 sample_o,
    output logic                         reject_o,
    output logic                         taint_o,
    output logic                         missing_o
);

  localparam int unsigned HistDepth = 2 * GridPoints;
  localparam int unsigned DiffW = VoutCodeW + 1;
  localparam int unsigned PredW = VoutCodeW + 2;
  localparam int unsigned RunW = 4;
  localparam logic [VoutCodeW-1:0] CodeMax = '1;

  typedef struct packed {
    logic       accepted;
    vout_code_t code;
  } slot_t;

  typedef struct packed {
    logic       valid;
    vout_code_t code;
    tag_t       tag;
    logic       tainted;
    logic       missing;
  } head_t;

  // Filter state
  vout_code_t                   newest_q;
  vout_code_t                   window_min_q;
  vout_code_t                   window_max_q;
  logic         [          1:0] window_count_q;
  vout_code_t                   last_q;
  logic                         last_valid_q;
  logic         [     RunW-1:0] run_q;
  slot_t        [HistDepth-1:0] hist_q;

  // Stage 2
  head_t                        head_2q;
  logic                         median_ok_q;
  logic         [    DiffW-1:0] diff_up_q;
  vout_code_t                   diff_down_q;
  slot_t                        source_near_q;
  slot_t                        source_far_q;

  // Stage 3
  head_t                        head_3q;
  logic                         median_ok_3q;
  logic                         slew_ok_q;
  logic                         extrapolate_q;
  logic signed  [    PredW-1:0] pred_raw_q;

  // Stage 4 and 5
  vout_sample_t                 out_4q;
  vout_sample_t                 out_5q;
  vout_sample_t                 out_q;
  logic         [          2:0] event_4q;
  logic         [          2:0] event_5q;
  logic         [          2:0] event_q;

  logic         [          2:0] phase_count;
  logic         [          3:0] period;
  slot_t                        source_near;
  slot_t                        source_far;
  vout_code_t                   magnitude;
  vout_code_t                   prediction;
  logic                         received;
  logic                         failed;
  logic                         escaped;
  logic                         accepted;
  logic                         rejected;
  vout_code_t                   out_code;
  logic                         in_flight;
  logic                         drop_now;
  logic                         drop_pending_q;

  // Select predictor sources one ripple period back
  always_comb begin
    phase_count = '0;
    for (int k = 0; k < NumPhases; k++) begin
      phase_count = phase_count + 3'(active_i[k]);
    end
    unique case (phase_count)
      3'd2:    period = 4'd6;
      3'd3:    period = 4'd4;
      3'd4:    period = 4'd3;
      3'd6:    period = 4'd2;
      default: period = 4'd12;
    endcase
    unique case (period)
      4'd6: begin
        source_near = hist_q[5];
        source_far  = hist_q[11];
      end
      4'd4: begin
        source_near = hist_q[3];
        source_far  = hist_q[7];
      end
      4'd3: begin
        source_near = hist_q[2];
        source_far  = hist_q[5];
      end
      4'd2: begin
        source_near = hist_q[1];
        source_far  = hist_q[3];
      end
      default: begin
        source_near = hist_q[11];
        source_far  = hist_q[23];
      end
    endcase
  end

  // Compare with the window and the last measurement
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_2q       <= '0;
      median_ok_q   <= 1'b0;
      diff_up_q     <= '0;
      diff_down_q   <= '0;
      source_near_q <= '0;
      source_far_q  <= '0;
    end else begin
      head_2q <= '{
          valid: valid_i,
          code: code_i,
          tag: tag_i,
          tainted: tainted_i,
          missing: missing_i
      };
      median_ok_q <= (window_count_q < 2'd2) || ((code_i >= window_min_q) && (code_i <= window_max_q));
      diff_up_q <= {1'b0, code_i} - {1'b0, last_q};
      diff_down_q <= last_q - code_i;
      source_near_q <= source_near;
      source_far_q <= source_far;
    end
  end

  // Check the slew and extrapolate
  assign magnitude = diff_up_q[DiffW-1] ? diff_down_q : diff_up_q[VoutCodeW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_3q       <= '0;
      median_ok_3q  <= 1'b0;
      slew_ok_q     <= 1'b0;
      extrapolate_q <= 1'b0;
      pred_raw_q    <= '0;
    end else begin
      head_3q <= head_2q;
      median_ok_3q <= median_ok_q;
      slew_ok_q <= !last_valid_q || (magnitude <= slew_limit_i);
      extrapolate_q <= source_near_q.accepted && source_far_q.accepted;
      pred_raw_q <= $signed({1'b0, source_near_q.code, 1'b0}) - $signed({2'b00, source_far_q.code});
    end
  end

  // Decide the sample
  always_comb begin
    if (extrapolate_q) begin
      if (pred_raw_q < 0) begin
        prediction = '0;
      end else if (pred_raw_q > $signed({2'b00, CodeMax})) begin
        prediction = CodeMax;
      end else begin
        prediction = pred_raw_q[VoutCodeW-1:0];
      end
    end else begin
      prediction = last_valid_q ? last_q : '0;
    end
    received = head_3q.valid && !head_3q.missing && !head_3q.tainted;
    failed   = !median_ok_3q || !slew_ok_q;
    escaped  = received && failed && (({1'b0, run_q} + 5'd1) >= {1'b0, escape_run_i});
    accepted = received && (!failed || escaped);
    rejected = received && failed && !escaped;
    out_code = accepted ? head_3q.code : prediction;
  end

  // Hold a dropped slot until the sample ahead of it has been pushed
  assign in_flight = busy_i || valid_i || head_2q.valid || head_3q.valid;
  assign drop_now  = (point_drop_i || drop_pending_q) && !in_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_pending_q <= 1'b0;
    end else begin
      drop_pending_q <= (point_drop_i || drop_pending_q) && in_flight;
    end
  end

  // Update the window, the run and the history
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_q       <= '0;
      window_min_q   <= '0;
      window_max_q   <= '0;
      window_count_q <= '0;
      last_q         <= '0;
      last_valid_q   <= 1'b0;
      run_q          <= '0;
      hist_q         <= '0;
    end else begin
      if (escaped) begin
        newest_q       <= head_3q.code;
        window_min_q   <= head_3q.code;
        window_max_q   <= head_3q.code;
        window_count_q <= 2'd2;
      end else if (received) begin
        newest_q       <= head_3q.code;
        window_min_q   <= (head_3q.code < newest_q) ? head_3q.code : newest_q;
        window_max_q   <= (head_3q.code > newest_q) ? head_3q.code : newest_q;
        window_count_q <= (window_count_q == 2'd2) ? 2'd2 : window_count_q + 2'd1;
      end

      if (accepted) begin
        last_q       <= head_3q.code;
        last_valid_q <= 1'b1;
      end

      if (accepted) begin
        run_q <= '0;
      end else if (rejected) begin
        run_q <= run_q + RunW'(1);
      end

      if (escaped) begin
        for (int i = 0; i < HistDepth; i++) begin
          hist_q[i] <= '{accepted: 1'b1, code: head_3q.code};
        end
      end else if (head_3q.valid) begin
        hist_q <= {hist_q[HistDepth-2:0], slot_t'{accepted: accepted, code: out_code}};
      end else if (drop_now) begin
        hist_q <= {hist_q[HistDepth-2:0], slot_t'{accepted: 1'b0, code: '0}};
      end
    end
  end

  // Delay to the fixed output clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_4q   <= '0;
      out_5q   <= '0;
      out_q    <= '0;
      event_4q <= '0;
      event_5q <= '0;
      event_q  <= '0;
    end else begin
      out_4q <= '{
          valid: head_3q.valid,
          code: out_code,
          tag: head_3q.tag,
          substituted: head_3q.valid && !accepted,
          missing: head_3q.valid && head_3q.missing
      };
      event_4q <= {
        rejected,
        head_3q.valid && !head_3q.missing && head_3q.tainted,
        head_3q.valid && head_3q.missing
      };
      out_5q <= out_4q;
      event_5q <= event_4q;
      out_q <= out_5q;
      event_q <= event_5q;
    end
  end

  assign sample_o  = out_q;
  assign reject_o  = event_q[2];
  assign taint_o   = event_q[1];
  assign missing_o = event_q[0];

  `QD_ASSERT(DropSingle_A, point_drop_i |-> !drop_pending_q)
  `QD_ASSERT(RunBounded_A, run_q <= 4'd14)
  `QD_ASSERT_KNOWN(SampleValidKnown_A, sample_o.valid)

endmodule
