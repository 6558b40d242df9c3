// Phase manager

`include "qd_assert.svh"

module qd_phase
  import qd_pkg::*;
#(
    parameter int unsigned IphZero = 512
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  cfg_phase_t                     cfg_i,
    input  phase_mask_t                    phase_en_i,
    input  timebase_t                      timebase_i,
    input  phase_current_t [NumPhases-1:0] current_i,
    input  cluster_sum_t                   cluster_i,
    input  phase_mask_t                    allowed_i,
    input  logic                           enable_i,
    input  logic                           transient_add_i,
    input  phase_mask_t                    zcd_i,
    input  phase_mask_t                    limit_i,
    input  logic                           matrix_ready_i,
    input  logic                           offset_ready_i,
    input  phase_total_t                   de_total_i,
    input  logic                           sag_i,
    input  logic                           settled_i,
    output phase_ctrl_t                    ctrl_o,
    output phase_total_t                   total_o,
    output phase_total_t                   mean_total_o,
    output bank_load_t                     load_o
);

  localparam int unsigned CurrentW = IphCodeW + 1;
  localparam int unsigned TotalW = PhaseTotalW;
  localparam int unsigned CompareW = CurrentSumW + 2;
  localparam int unsigned CountW = 3;
  localparam int unsigned SlotW = 3;
  localparam int unsigned DwellW = 8;

  typedef logic [CountW-1:0] count_t;
  typedef logic signed [CompareW-1:0] level_t;

  logic unused_timebase;
  assign unused_timebase = ^{timebase_i.now, timebase_i.period, timebase_i.master_index};

  function automatic level_t level(logic [CurrentSumW-1:0] value);
    return level_t'({2'b00, value});
  endfunction

  // Candidates and the mask in use
  phase_mask_t candidates;
  phase_mask_t applied_q;
  phase_mask_t active;
  logic        managed;

  assign candidates = phase_en_i & allowed_i;
  assign managed    = cfg_i.enable;
  assign active     = managed ? (applied_q & candidates) : candidates;

  // Latest clean phase currents
  logic signed [NumPhases-1:0][CurrentW-1:0] current_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
    end else begin
      for (int k = 0; k < NumPhases; k++) begin
        if (current_i[k].valid && !current_i[k].valley_tainted && !current_i[k].peak_tainted) begin
          current_q[k] <= CurrentW'(current_i[k].valley) + CurrentW'(current_i[k].peak) -
              CurrentW'(2 * IphZero);
        end
      end
    end
  end

  // Total current of the active phases
  logic signed [TotalW-1:0] total_d;
  logic signed [TotalW-1:0] total_q;

  always_comb begin
    total_d = '0;
    for (int k = 0; k < NumPhases; k++) begin
      if (active[k]) begin
        total_d = total_d + TotalW'($signed(current_q[k]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q <= '0;
    end else begin
      total_q <= total_d;
    end
  end

  // Cluster total of the active phases over one period, closed by each peak of the lowest active
  // phase. The midpoints of the coupled windings read far below their mean currents when the
  // ripple is large against the load, while the time mean of the cluster samples does not.
  phase_mask_t  current_valid;
  phase_total_t cluster_total;

  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      current_valid[k] = current_i[k].valid;
    end
  end

  qd_phase_load #(
      .IphZero(IphZero)
  ) u_load (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active),
      .current_valid_i(current_valid),
      .cluster_i      (cluster_i),
      .total_o        (cluster_total)
  );

  // Phase count and thresholds. In diode emulation the cluster total no longer follows the load,
  // so the count keeps the midpoint total there, which reads above the load.
  logic                      de_q;
  phase_total_t              decision_total;
  level_t                    total_level;
  count_t                    count;
  count_t                    candidate_count;
  level_t                    add_level;
  level_t                    shed_level;
  logic         [DwellW-1:0] dwell_q;
  logic                      dwell_done;
  logic                      changing_q;
  phase_mask_t               target_q;
  logic                      boundary;

  // Keep the count of the mask in use when a fault removes one of its phases, so that the next
  // boundary puts the next phase of the shedding order in its place without waiting for the dwell
  count_t                    held_q;

  assign boundary        = timebase_i.master_start;
  assign decision_total  = de_q ? total_q : cluster_total;
  assign total_level     = level_t'(decision_total);
  assign candidate_count = count_t'($countones(candidates));
  assign count           = (held_q > candidate_count) ? candidate_count : held_q;

  // Select the add and shed thresholds of the count
  always_comb begin
    unique case (count)
      3'd1:    add_level = level(cfg_i.add_thr_1);
      3'd2:    add_level = level(cfg_i.add_thr_2);
      3'd3:    add_level = level(cfg_i.add_thr_3);
      3'd4:    add_level = level(cfg_i.add_thr_4);
      default: add_level = level(cfg_i.add_thr_5);
    endcase
    unique case (count)
      3'd2:    shed_level = level(cfg_i.add_thr_1);
      3'd3:    shed_level = level(cfg_i.add_thr_2);
      3'd4:    shed_level = level(cfg_i.add_thr_3);
      3'd5:    shed_level = level(cfg_i.add_thr_4);
      default: shed_level = level(cfg_i.add_thr_5);
    endcase
  end

  // Keep rank of each phase, counted from the last shedding slot down
  phase_mask_t                 ranked;
  count_t      [NumPhases-1:0] rank;

  always_comb begin
    logic        [NumPhases-1:0] slot_valid;
    count_t      [NumPhases-1:0] slot_rank;
    logic        [    SlotW-1:0] slot_phase;
    phase_mask_t                 named;
    count_t                      taken;
    named  = '0;
    taken  = '0;
    ranked = '0;
    rank   = '0;
    for (int slot = NumPhases - 1; slot >= 0; slot--) begin
      slot_phase       = cfg_i.priority_order[slot*SlotW+:SlotW];
      slot_valid[slot] = 1'b0;
      slot_rank[slot]  = taken;
      if (slot_phase < SlotW'(NumPhases)) begin
        slot_valid[slot]  = candidates[slot_phase] && !named[slot_phase];
        named[slot_phase] = 1'b1;
      end
      if (slot_valid[slot]) begin
        ranked[slot_phase] = 1'b1;
        rank[slot_phase]   = slot_rank[slot];
        taken              = taken + count_t'(1);
      end
    end
  end

  // Register the ranking, the count and its thresholds
  phase_mask_t                 ranked_q;
  count_t      [NumPhases-1:0] rank_q;
  count_t                      count_q;
  logic                        room_q;
  level_t                      add_level_q;
  level_t                      shed_level_q;
  level_t                      total_level_q;
  level_t                      raised_level_q;

  // Add the hysteresis to the total instead of taking it off the threshold, to keep the adder
  // off the count path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ranked_q       <= '0;
      rank_q         <= '0;
      count_q        <= '0;
      room_q         <= 1'b0;
      add_level_q    <= '0;
      shed_level_q   <= '0;
      total_level_q  <= '0;
      raised_level_q <= '0;
    end else begin
      ranked_q       <= ranked;
      rank_q         <= rank;
      count_q        <= count;
      room_q         <= count < candidate_count;
      add_level_q    <= add_level;
      shed_level_q   <= shed_level;
      total_level_q  <= total_level;
      raised_level_q <= total_level + level(cfg_i.shed_hyst);
    end
  end

  // Compare the total and prepare both keep masks
  logic        add;
  logic        shed;
  count_t      step_count;
  phase_mask_t keep_base;
  phase_mask_t keep_step;
  logic        step_q;
  logic        shed_q;
  count_t      base_count_q;
  count_t      step_count_q;
  phase_mask_t keep_base_q;
  phase_mask_t keep_step_q;

  assign add        = room_q && ((count_q == '0) || (total_level_q > add_level_q));
  assign shed       = !add && (count_q > count_t'(1)) && (raised_level_q < shed_level_q);
  assign step_count = add ? (count_q + count_t'(1)) : (count_q - count_t'(1));

  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      keep_base[k] = ranked_q[k] && (rank_q[k] < count_q);
      keep_step[k] = ranked_q[k] && (rank_q[k] < step_count);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q       <= 1'b0;
      shed_q       <= 1'b0;
      base_count_q <= '0;
      step_count_q <= '0;
      keep_base_q  <= '0;
      keep_step_q  <= '0;
    end else begin
      step_q       <= add || shed;
      shed_q       <= shed;
      base_count_q <= count_q;
      step_count_q <= step_count;
      keep_base_q  <= keep_base;
      keep_step_q  <= keep_step;
    end
  end

  // Note a current limit of an active phase since the last boundary
  logic limited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limited_q <= 1'b0;
    end else begin
      limited_q <= ((limit_i & active) != '0) || (limited_q && !boundary);
    end
  end

  // Decide at a boundary from the values of two clocks before
  count_t      new_count;
  phase_mask_t target;
  logic        stepping;
  logic        decide;
  logic        start_change;

  // Hold a shed after a cycle-by-cycle limit. A truncated pulse is sampled on its falling slope,
  // so the total then reads below the load and would shed a phase that the load still needs.
  assign stepping     = dwell_done && step_q && !(shed_q && limited_q);
  assign dwell_done   = dwell_q >= cfg_i.dwell_periods;
  assign new_count    = stepping ? step_count_q : base_count_q;
  assign target       = stepping ? keep_step_q : keep_base_q;
  assign decide       = managed && enable_i && !transient_add_i && !changing_q && boundary;

  // A target that holds a phase lost since it was ranked is skipped, and the next boundary decides
  assign start_change = decide && (target != active) && ((target & ~candidates) == '0);

  // Apply a change once both banks are loaded
  bank_load_t  load_q;
  phase_mask_t requested_q;
  logic        requested_valid_q;
  logic        apply;

  assign apply = managed && enable_i && !transient_add_i && changing_q && boundary &&
      matrix_ready_i && offset_ready_i && !load_q.valid && requested_valid_q &&
      (requested_q == target_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      applied_q  <= '0;
      held_q     <= '0;
      changing_q <= 1'b0;
      target_q   <= '0;
    end else if (!managed) begin
      applied_q  <= candidates;
      held_q     <= candidate_count;
      changing_q <= 1'b0;
    end else if (transient_add_i) begin
      applied_q  <= candidates;
      held_q     <= candidate_count;
      changing_q <= 1'b0;
    end else if (apply) begin
      applied_q  <= target_q & candidates;
      held_q     <= count_t'($countones(target_q & candidates));
      changing_q <= 1'b0;
    end else begin
      applied_q <= applied_q & candidates;
      held_q    <= count;

      // Drop a change whose target has lost a phase, so the next boundary decides again
      if (!enable_i || (changing_q && ((target_q & ~candidates) != '0))) begin
        changing_q <= 1'b0;
      end else if (start_change) begin
        changing_q <= 1'b1;
        target_q   <= target;
      end
    end
  end

  // Boundaries since the last change
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dwell_q <= '0;
    end else if ((managed && transient_add_i) || apply) begin
      dwell_q <= '0;
    end else if (boundary && dwell_q != '1) begin
      dwell_q <= dwell_q + DwellW'(1);
    end
  end

  // Bank load requests
  phase_mask_t wanted;

  assign wanted = changing_q ? target_q : active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q            <= '0;
      requested_q       <= '0;
      requested_valid_q <= 1'b0;
    end else begin
      load_q.valid <= !requested_valid_q || (wanted != requested_q);
      load_q.bank  <= wanted;
      if (!requested_valid_q || wanted != requested_q) begin
        requested_q       <= wanted;
        requested_valid_q <= 1'b1;
      end
    end
  end

  assign load_o = load_q;

  // Diode emulation
  logic   de_allowed;
  logic   zero_cross_q;
  logic   light_q;
  logic   heavy_q;
  level_t de_enter;
  level_t de_exit;
  level_t cluster_level;

  assign de_allowed = managed && cfg_i.de_enable && enable_i && !transient_add_i;
  assign de_enter   = level(cfg_i.de_thr);
  assign de_exit    = level(cfg_i.de_thr) + level(cfg_i.de_hyst);
  assign cluster_level = level_t'(cluster_total);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_cross_q <= 1'b0;
    end else if (boundary) begin
      zero_cross_q <= 1'b0;
    end else if ((zcd_i & active) != '0) begin
      zero_cross_q <= 1'b1;
    end
  end

  // Compare the totals a clock ahead of the boundary. In diode emulation the mean of peak and
  // valley reads above the load, so the exit compares the total scaled by the duty instead.
  logic positive_q;
  logic sag_q;
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      light_q    <= 1'b0;
      positive_q <= 1'b0;
      heavy_q    <= 1'b0;
      sag_q      <= 1'b0;
      settled_q  <= 1'b0;
    end else begin
      light_q    <= cluster_level < de_enter;
      positive_q <= cluster_level > level_t'(0);
      heavy_q    <= level_t'(de_total_i) > de_exit;
      sag_q      <= sag_i;
      settled_q  <= settled_i;
    end
  end

  // Average the total over blocks of boundaries
  localparam int unsigned BlockW = $clog2(PhaseDeBlock);
  localparam int unsigned BlockSumW = TotalW + BlockW;

  logic         [   BlockW-1:0] block_count_q;
  logic signed  [BlockSumW-1:0] block_sum_q;
  logic signed  [BlockSumW-1:0] block_sum_next;
  phase_total_t                 mean_total_q;

  assign block_sum_next = block_sum_q + BlockSumW'(cluster_total);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_count_q <= '0;
      block_sum_q   <= '0;
      mean_total_q  <= '0;
    end else if (boundary) begin
      block_count_q <= block_count_q + BlockW'(1);
      if (block_count_q == '1) begin
        block_sum_q  <= '0;
        mean_total_q <= phase_total_t'(block_sum_next >>> BlockW);
      end else begin
        block_sum_q <= block_sum_next;
      end
    end
  end

  // Count boundaries with a light total, a settled output and an unchanged mask
  localparam int unsigned SteadyW = $clog2(PhaseDeSteady + 1);

  phase_mask_t               steady_mask_q;
  logic        [SteadyW-1:0] steady_q;
  logic                      steady_done;

  assign steady_done = steady_q >= SteadyW'(PhaseDeSteady - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steady_mask_q <= '0;
      steady_q      <= '0;
    end else begin
      steady_mask_q <= active;
      if (!de_allowed || de_q || active != steady_mask_q) begin
        steady_q <= '0;
      end else if (boundary) begin
        if (!light_q || !positive_q || !settled_q) begin
          steady_q <= '0;
        end else if (!steady_done) begin
          steady_q <= steady_q + SteadyW'(1);
        end
      end
    end
  end

  // Count boundaries since the last exit
  localparam int unsigned DeRetryW = $clog2(PhaseDeRetry + 1);

  logic [DeRetryW-1:0] retry_q;
  logic                retry_done;

  assign retry_done = retry_q >= DeRetryW'(PhaseDeRetry);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_q <= DeRetryW'(PhaseDeRetry);
    end else if (de_q) begin
      retry_q <= '0;
    end else if (boundary && !retry_done) begin
      retry_q <= retry_q + DeRetryW'(1);
    end
  end

  // Skip the exit at the first boundaries after the entry, then leave when the output sags or
  // after the corrected total stays high at three boundaries in a row. The first pulses run on
  // the old duty while the windings still overlap, and one reading can lie well above the load.
  localparam int unsigned DeSettleBoundaries = 2;
  localparam int unsigned DeExitBoundaries = 3;
  localparam int unsigned DeAgeW = 2;

  logic [DeAgeW-1:0] de_age_q;
  logic [DeAgeW-1:0] heavy_run_q;
  logic              de_settled;
  logic              enter;
  logic              leave;

  assign de_settled = de_age_q >= DeAgeW'(DeSettleBoundaries);
  assign enter = !de_q && light_q && positive_q && settled_q && steady_done && zero_cross_q &&
      retry_done;
  assign leave = de_q && de_settled &&
      (sag_q || (heavy_q && (heavy_run_q >= DeAgeW'(DeExitBoundaries - 1))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      de_q        <= 1'b0;
      de_age_q    <= '0;
      heavy_run_q <= '0;
    end else if (!de_allowed) begin
      de_q        <= 1'b0;
      de_age_q    <= '0;
      heavy_run_q <= '0;
    end else if (boundary) begin
      if (enter) begin
        de_q        <= 1'b1;
        de_age_q    <= '0;
        heavy_run_q <= '0;
      end else if (leave) begin
        de_q <= 1'b0;
      end else if (de_q && !de_settled) begin
        de_age_q <= de_age_q + DeAgeW'(1);
      end else if (de_q && !heavy_q) begin
        heavy_run_q <= '0;
      end else if (de_q && heavy_run_q != '1) begin
        heavy_run_q <= heavy_run_q + DeAgeW'(1);
      end
    end
  end

  assign total_o                = total_q;
  assign mean_total_o           = mean_total_q;
  assign ctrl_o.active          = active;
  assign ctrl_o.diode_emulation = de_q ? active : '0;
  assign ctrl_o.de_on           = de_q;

  // Properties
  logic        [DwellW-1:0] since_change_q;
  phase_mask_t              past_kept_q;
  logic                     past_managed_q;
  logic                     past_transient_q;
  logic                     mask_changed;

  // A change of the mask in use other than losing phases restarts the count
  assign mask_changed = managed && past_managed_q && (applied_q != past_kept_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_change_q   <= '0;
      past_kept_q      <= '0;
      past_managed_q   <= 1'b0;
      past_transient_q <= 1'b0;
    end else begin
      past_kept_q      <= applied_q & candidates;
      past_managed_q   <= managed;
      past_transient_q <= managed && transient_add_i;
      if (managed && transient_add_i) begin
        since_change_q <= '0;
      end else if (mask_changed) begin
        // The change shows a clock late, so a boundary in this clock already follows it
        since_change_q <= DwellW'(boundary);
      end else if (boundary && since_change_q != '1) begin
        since_change_q <= since_change_q + DwellW'(1);
      end
    end
  end

  `QD_ASSERT(ActiveAllowed_A, (ctrl_o.active & ~(allowed_i & phase_en_i)) == '0)
  `QD_ASSERT(HeldCountCovers_A, count_t'($countones(applied_q)) <= held_q)
  `QD_ASSERT(DiodeEmulationActive_A, (ctrl_o.diode_emulation & ~ctrl_o.active) == '0)
  `QD_ASSERT(DiodeEmulationOff_A, ctrl_o.de_on || ctrl_o.diode_emulation == '0)
  `QD_ASSERT_IMPL(DiodeEmulationEntry_A, ctrl_o.de_on && !$past(ctrl_o.de_on), $past
                  (cluster_total, 2) > 0 && $past(retry_done))
  `QD_ASSERT_IMPL(
      PhaseAddLoaded_A, managed && past_managed_q && !past_transient_q && (ctrl_o.active & ~$past
      (ctrl_o.active)) != '0, $past(boundary && matrix_ready_i && offset_ready_i && !load_q.valid)
      && $past(requested_q) == $past(target_q) && (ctrl_o.active & ~$past(target_q)) == '0)
  `QD_ASSERT_IMPL(MaskAtBoundary_A, mask_changed && !past_transient_q, $past(boundary))
  `QD_ASSERT_IMPL(DwellRespected_A, decide && new_count != base_count_q && !mask_changed,
                  since_change_q >= cfg_i.dwell_periods)
  `QD_ASSERT_NEXT(TransientAddsAll_A, managed && transient_add_i, !managed || applied_q == $past
                  (candidates))
  `QD_ASSERT_KNOWN(PhaseKnown_A, {ctrl_o, load_o})

endmodule
