// Matrix row issue, integrators and trims

`include "qd_assert.svh"

module qd_matrix_ctrl
  import qd_pkg::*;
#(
    parameter int unsigned SumW = IphCodeW + 1
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     enable_i,
    input  logic           [         15:0]           gain_i,
    input  phase_timing_t  [NumPhases-1:0]           timing_i,
    input  phase_mask_t                              active_i,
    input  logic                                     pause_i,
    input  phase_mask_t                              fresh_i,
    input  logic           [NumPhases-1:0][SumW-1:0] sums_i,
    input  logic                                     bank_valid_i,
    input  phase_mask_t                              bank_mask_i,
    input  logic                                     bank_busy_i,
    input  logic                                     row_done_i,
    input  logic           [PhaseIdxW-1:0]           row_done_phase_i,
    input  logic                                     row_write_i,
    input  phase_mask_t                              row_write_mask_i,
    input  matrix_update_t [NumPhases-1:0]           row_update_i,
    input  logic           [    TrimW-2:0]           limit_i,
    input  matrix_row_t                              row_result_i,
    output phase_mask_t                              keep_o,
    output logic                                     issue_o,
    output logic           [PhaseIdxW-1:0]           issue_phase_o,
    output logic           [NumPhases-1:0][SumW-1:0] issue_sums_o,
    output phase_mask_t                              issue_mask_o,
    output logic                                     issue_good_o,
    output logic                                     rows_quiet_o,
    output logic           [         15:0]           gain_o,
    output matrix_integ_t  [NumPhases-1:0]           integ_o,
    output matrix_row_t    [NumPhases-1:0]           last_o,
    output trim_t          [NumPhases-1:0]           trim_o,
    output phase_mask_t                              late_o
);

  localparam int unsigned GapW = 4;
  localparam int unsigned IssueSpacing = NumPhases;
  localparam int unsigned LoadSpacing = 8;

  typedef logic [NumPhases-1:0][SumW-1:0] sums_t;
  typedef logic [PhaseIdxW-1:0] phase_idx_t;

  // Leave the edge timing unused
  logic unused_timing;
  always_comb begin
    unused_timing = 1'b0;
    for (int k = 0; k < NumPhases; k++) begin
      unused_timing ^= ^{
        timing_i[k].run,
        timing_i[k].period_start,
        timing_i[k].next_rise_valid,
        timing_i[k].next_rise,
        timing_i[k].next_fall_valid,
        timing_i[k].next_fall,
        timing_i[k].on_time
      };
    end
  end

  // Rows run only while enabled and not paused
  logic        run;
  phase_mask_t keep;

  assign run  = enable_i && !pause_i;
  assign keep = run ? active_i : '0;

  // Accepted rows and their snapshots
  phase_mask_t                 accept;
  phase_mask_t                 pending_q;
  phase_mask_t                 pending_d;
  phase_mask_t                 in_flight_q;
  phase_mask_t                 in_flight_d;
  sums_t       [NumPhases-1:0] snap_sums_q;
  phase_mask_t [NumPhases-1:0] snap_mask_q;

  assign accept = fresh_i & keep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_sums_q <= '0;
      snap_mask_q <= '0;
    end else begin
      for (int k = 0; k < NumPhases; k++) begin
        if (accept[k]) begin
          snap_sums_q[k] <= sums_i;
          snap_mask_q[k] <= active_i;
        end
      end
    end
  end

  // Issue the lowest ready row, six clocks apart
  logic        [GapW-1:0] gap_q;
  phase_mask_t            issuable;
  phase_mask_t            issue_onehot;
  logic                   issue;
  phase_idx_t             issue_phase;
  logic                   issue_good;

  assign issuable = pending_q & ~in_flight_q & keep;

  always_comb begin
    issue_onehot = '0;
    issue_phase  = '0;
    if (gap_q >= GapW'(IssueSpacing) && !bank_busy_i) begin
      for (int k = NumPhases - 1; k >= 0; k--) begin
        if (issuable[k]) begin
          issue_onehot = phase_mask_t'(1) << k;
          issue_phase  = phase_idx_t'(k);
        end
      end
    end
  end

  assign issue = issue_onehot != '0;
  assign issue_good = bank_valid_i && (bank_mask_i == snap_mask_q[issue_phase]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '1;
    end else if (issue) begin
      gap_q <= GapW'(1);
    end else if (gap_q != '1) begin
      gap_q <= gap_q + GapW'(1);
    end
  end

  // Row state per phase
  phase_mask_t done_onehot;

  assign done_onehot = row_done_i ? phase_mask_t'(1) << row_done_phase_i : '0;
  assign pending_d   = ((pending_q & ~issue_onehot) | accept) & keep;
  assign in_flight_d = ((in_flight_q & ~done_onehot) & keep) | issue_onehot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= '0;
      in_flight_q <= '0;
    end else begin
      pending_q   <= pending_d;
      in_flight_q <= in_flight_d;
    end
  end

  // Register the gain, so that its route from the configuration register gets a clock of its own
  logic [15:0] gain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= '0;
    end else begin
      gain_q <= gain_i;
    end
  end

  // Clamp the row's updates to the trim limit
  matrix_update_t                 limit_high;
  matrix_update_t                 limit_low;
  matrix_integ_t  [NumPhases-1:0] row_value;

  assign limit_high = $signed(
      {{(MatrixUpdateW - TrimW + 1 - TrimFracW) {1'b0}}, limit_i, TrimFracW'(0)}
  );
  assign limit_low = -limit_high;

  always_comb begin
    for (int j = 0; j < NumPhases; j++) begin
      if ($signed(row_update_i[j]) > limit_high) begin
        row_value[j] = matrix_integ_t'(limit_high);
      end else if ($signed(row_update_i[j]) < limit_low) begin
        row_value[j] = matrix_integ_t'(limit_low);
      end else begin
        row_value[j] = matrix_integ_t'(row_update_i[j]);
      end
    end
  end

  // Integrators, every one of the row's set written together, and the row result of each
  // phase's last written row
  matrix_integ_t [NumPhases-1:0] integ_q;
  matrix_row_t   [NumPhases-1:0] last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q <= '0;
      last_q  <= '0;
    end else begin
      for (int k = 0; k < NumPhases; k++) begin
        if (!enable_i || !active_i[k]) begin
          integ_q[k] <= '0;
          last_q[k]  <= '0;
        end else if (row_write_i && row_write_mask_i[k]) begin
          integ_q[k] <= row_value[k];
          if (row_done_phase_i == phase_idx_t'(k)) begin
            last_q[k] <= row_result_i;
          end
        end
      end
    end
  end

  // Round the integrators to whole duty LSBs
  trim_t         [NumPhases-1:0] trim_q;
  matrix_integ_t [NumPhases-1:0] integ_half;

  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      integ_half[k] = integ_q[k] + (matrix_integ_t'(1) <<< (TrimFracW - 1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_q <= '0;
    end else begin
      for (int k = 0; k < NumPhases; k++) begin
        if (!enable_i || !active_i[k]) begin
          trim_q[k] <= '0;
        end else begin
          trim_q[k] <= trim_t'(integ_half[k] >>> TrimFracW);
        end
      end
    end
  end

  // The rounding drops the fraction bits
  logic unused_fraction;
  always_comb begin
    unused_fraction = 1'b0;
    for (int k = 0; k < NumPhases; k++) begin
      unused_fraction ^= ^integ_half[k][TrimFracW-1:0];
    end
  end

  // Late rows
  phase_mask_t late_q;
  phase_mask_t update;

  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      update[k] = timing_i[k].update;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= '0;
    end else begin
      late_q <= update & (pending_q | in_flight_q);
    end
  end

  // Drive the outputs
  assign keep_o        = keep;
  assign issue_o       = issue;
  assign issue_phase_o = issue_phase;
  assign issue_sums_o  = snap_sums_q[issue_phase];
  assign issue_mask_o  = snap_mask_q[issue_phase];
  assign issue_good_o  = issue_good;
  assign rows_quiet_o  = gap_q >= GapW'(LoadSpacing);
  assign gain_o        = gain_q;
  assign integ_o       = integ_q;
  assign last_o        = last_q;
  assign trim_o        = trim_q;
  assign late_o        = late_q;

  // Check the rows and trims
  `QD_ASSERT(IssueSpacing_A, !issue || gap_q >= GapW'(IssueSpacing))
  `QD_ASSERT(IssueNotInFlight_A, (issue_onehot & in_flight_q) == '0)
  `QD_ASSERT(IssueNoLoad_A, !issue || !bank_busy_i)
  `QD_ASSERT_IMPL(DoneInFlight_A, row_done_i && keep[row_done_phase_i],
                  in_flight_q[row_done_phase_i])

  for (genvar k = 0; k < NumPhases; k++) begin : gen_trim_checks
    `QD_ASSERT_NEXT(TrimInactiveZero_A, !active_i[k] || !enable_i,
                    trim_o[k] == '0 && integ_q[k] == '0 && last_q[k] == '0)
  end

endmodule
