// Phase manager proof wrapper

`include "qd_assert.svh"

module qd_phase_formal
  import qd_pkg::*;
#(
    parameter logic [7:0] DwellMax = 8'd3
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input cfg_phase_t                     cfg_i,
    input phase_mask_t                    phase_en_i,
    input timebase_t                      timebase_i,
    input phase_current_t [NumPhases-1:0] current_i,
    input cluster_sum_t                   cluster_i,
    input phase_mask_t                    allowed_i,
    input logic                           enable_i,
    input logic                           transient_add_i,
    input phase_mask_t                    zcd_i,
    input phase_mask_t                    limit_i,
    input logic                           matrix_ready_i,
    input logic                           offset_ready_i,
    input phase_total_t                   de_total_i,
    input logic                           sag_i,
    input logic                           settled_i
);

  localparam int unsigned DwellW = 8;

  phase_ctrl_t  ctrl;
  phase_total_t total;
  phase_total_t mean_total;
  bank_load_t   load;

  qd_phase u_phase (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .phase_en_i     (phase_en_i),
      .timebase_i     (timebase_i),
      .current_i      (current_i),
      .cluster_i      (cluster_i),
      .allowed_i      (allowed_i),
      .enable_i       (enable_i),
      .transient_add_i(transient_add_i),
      .zcd_i          (zcd_i),
      .limit_i        (limit_i),
      .matrix_ready_i (matrix_ready_i),
      .offset_ready_i (offset_ready_i),
      .de_total_i     (de_total_i),
      .sag_i          (sag_i),
      .settled_i      (settled_i),
      .ctrl_o         (ctrl),
      .total_o        (total),
      .mean_total_o   (mean_total),
      .load_o         (load)
  );

  phase_mask_t candidates;
  logic        boundary;

  assign candidates = phase_en_i & allowed_i;
  assign boundary   = timebase_i.master_start;

  // Past values and the last bank requested
  logic        past_valid_q;
  logic        past_managed_q;
  logic        past_transient_q;
  logic        past_ready_boundary_q;
  phase_mask_t past_active_q;
  phase_mask_t past_requested_q;
  phase_mask_t requested_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q          <= 1'b0;
      past_managed_q        <= 1'b0;
      past_transient_q      <= 1'b0;
      past_ready_boundary_q <= 1'b0;
      past_active_q         <= '0;
      past_requested_q      <= '0;
      requested_q           <= '0;
    end else begin
      past_valid_q          <= 1'b1;
      past_managed_q        <= cfg_i.enable;
      past_transient_q      <= transient_add_i;
      past_ready_boundary_q <= boundary && matrix_ready_i && offset_ready_i && !load.valid;
      past_active_q         <= ctrl.active;
      past_requested_q      <= requested_q;
      if (load.valid) requested_q <= load.bank;
    end
  end

  // Joins and drops of the mask in use, apart from phases that left the candidates
  logic        steady;
  phase_mask_t joined;
  phase_mask_t dropped;
  logic        mask_moved;

  assign steady     = past_valid_q && cfg_i.enable && past_managed_q && !past_transient_q;
  assign joined     = ctrl.active & ~past_active_q;
  assign dropped    = past_active_q & ~ctrl.active & candidates;
  assign mask_moved = joined != '0 || dropped != '0;

  // Count boundaries since the mask last moved or a transient add was seen
  logic [DwellW-1:0] since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '0;
    end else if (cfg_i.enable && transient_add_i) begin
      since_q <= '0;
    end else if (steady && mask_moved) begin
      // The move shows a clock after the change, so its boundary already counts
      since_q <= DwellW'(boundary);
    end else if (boundary && since_q != '1) begin
      since_q <= since_q + 1'b1;
    end
  end

  // Sign of the cluster total two clocks back and boundaries since diode emulation was last on.
  // Both counts stop at the bound that the entry property compares with, where they equal or
  // bound the unit's own counts.
  logic              positive_1_q;
  logic              positive_2_q;
  logic              past_de_on_q;
  logic [DwellW-1:0] since_de_q;
  logic [DwellW-1:0] past_since_de_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      positive_1_q    <= 1'b0;
      positive_2_q    <= 1'b0;
      past_de_on_q    <= 1'b0;
      since_de_q      <= DwellW'(PhaseDeRetry);
      past_since_de_q <= DwellW'(PhaseDeRetry);
    end else begin
      positive_1_q    <= u_phase.cluster_total > 0;
      positive_2_q    <= positive_1_q;
      past_de_on_q    <= ctrl.de_on;
      past_since_de_q <= since_de_q;
      if (ctrl.de_on) begin
        since_de_q <= '0;
      end else if (boundary && since_de_q != DwellW'(PhaseDeRetry)) begin
        since_de_q <= since_de_q + 1'b1;
      end
    end
  end

  // Boundaries since the active mask last changed
  logic [DwellW-1:0] since_active_q;
  logic [DwellW-1:0] past_since_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_active_q      <= '0;
      past_since_active_q <= '0;
    end else begin
      past_since_active_q <= since_active_q;
      if (ctrl.active != past_active_q) begin
        since_active_q <= '0;
      end else if (boundary && since_active_q != DwellW'(PhaseDeSteady - 1)) begin
        since_active_q <= since_active_q + 1'b1;
      end
    end
  end

  logic unused_totals;
  assign unused_totals = ^{total, mean_total};

  logic de_entry_kept;

  assign de_entry_kept = !(ctrl.de_on && !past_de_on_q) ||
      (past_valid_q && positive_2_q && past_since_de_q >= DwellW'(PhaseDeRetry) &&
       past_since_active_q >= DwellW'(PhaseDeSteady - 1));

  // Lemmas that carry the entry property through the counts and the sign of the unit
  logic de_tracked;

  assign de_tracked = since_de_q <= DwellW'(PhaseDeRetry) &&
      since_active_q <= DwellW'(PhaseDeSteady - 1) && DwellW'(u_phase.retry_q) == since_de_q &&
      DwellW'(u_phase.steady_q) <= since_active_q && u_phase.positive_q == positive_1_q;

  logic active_allowed;
  logic mask_at_boundary;
  logic add_loaded;
  logic dwell_kept;

  assign active_allowed = (ctrl.active & ~candidates) == '0;
  assign mask_at_boundary = !steady || !mask_moved || past_ready_boundary_q;
  assign add_loaded = !steady || joined == '0 ||
      (past_ready_boundary_q && (ctrl.active & ~past_requested_q) == '0);
  assign dwell_kept = !(u_phase.decide && u_phase.new_count != u_phase.base_count_q) ||
      since_q >= cfg_i.dwell_periods;

`ifdef FORMAL
  // Reset once at the start
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // Shrink the dwell to a few periods
  always_comb begin
    assume (cfg_i.dwell_periods <= DwellMax);
  end

  always_comb begin
    if (rst_ni && !init_q) begin
`ifdef PHASE_DWELL
      phase_dwell_kept : assert (dwell_kept);
`else
      phase_active_allowed : assert (active_allowed);
      phase_mask_at_boundary : assert (mask_at_boundary);
      phase_add_loaded : assert (add_loaded);
      phase_de_entry_kept : assert (de_entry_kept);
      phase_de_tracked : assert (de_tracked);
`endif
    end
  end
`else
  `QD_ASSERT(PhaseFormalActiveAllowed_A, active_allowed)
  `QD_ASSERT(PhaseFormalMaskAtBoundary_A, mask_at_boundary)
  `QD_ASSERT(PhaseFormalAddLoaded_A, add_loaded)
  `QD_ASSERT(PhaseFormalDwellKept_A, dwell_kept)
  `QD_ASSERT(PhaseFormalDeEntryKept_A, de_entry_kept)
  `QD_ASSERT(PhaseFormalDeTracked_A, de_tracked)
`endif

endmodule
