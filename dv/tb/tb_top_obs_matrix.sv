// Balancing matrix observer

module tb_top_obs_matrix
  import qd_pkg::*;
  import tb_top_phase_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input cfg_matrix_t                    cfg_i,
    input phase_mask_t                    active_i,
    input logic                           pause_i,
    input bank_load_t                     load_i,
    input logic                           reload_i,
    input store_req_t                     store_o,
    input store_rsp_t                     store_i,
    input logic                           ready_o,
    input phase_current_t [NumPhases-1:0] current_i,
    input cluster_codes_t                 codes_i,
    input trim_t          [NumPhases-1:0] trim_o,
    input phase_mask_t                    late_o,
    input matrix_integ_t  [NumPhases-1:0] integ_i,
    input logic                           row_write_i,
    input logic           [PhaseIdxW-1:0] row_phase_i,
    input phase_mask_t                    row_mask_i
);
  // Floating-point bank: the inductance matrix of the plant in nH over 2500 nH
  localparam real InductanceNh[6][6] = '{
      '{2000.0, -405.0, -218.0, -121.0, -70.0, -50.0},
      '{-405.0, 2050.0, -441.0, -184.0, -141.0, -81.0},
      '{-218.0, -441.0, 1960.0, -379.0, -236.0, -99.0},
      '{-121.0, -184.0, -379.0, 2030.0, -421.0, -202.0},
      '{-70.0, -141.0, -236.0, -421.0, 1980.0, -360.0},
      '{-50.0, -81.0, -99.0, -202.0, -360.0, 2020.0}
  };
  localparam real NormNh = 2500.0;
  localparam real FracScale = real'(1 << TrimFracW);
  localparam real PropWeight = real'(1 << MatrixPropShift);

  real sums         [NumPhases];
  real snapshot     [NumPhases] [NumPhases];
  int  snapshot_mask[NumPhases];

  // Floating-point row result of the last written row of each phase and its rounding bound
  real last_row     [NumPhases];
  real last_spread  [NumPhases];

  // Floating-point row result of a snapshot of the sums and the bound of the fixed-point row
  // result from the matrix document
  function automatic void float_row(int phase, output real row, output real spread);
    real mean;
    int  count;
    count = 0;
    mean  = 0.0;
    row    = 0.0;
    spread = 0.0;
    for (int j = 0; j < NumPhases; j++) begin
      if (snapshot_mask[phase] >> j & 1) begin
        mean += real'(snapshot[phase][j]);
        count++;
      end
    end
    if (count == 0) return;
    mean = mean / real'(count);
    for (int j = 0; j < NumPhases; j++) begin
      if (snapshot_mask[phase] >> j & 1) begin
        real error;
        real weight;
        error  = real'(snapshot[phase][j]) - mean;
        weight = InductanceNh[phase][j] / NormNh;
        if (weight < 0.0) weight = -weight;
        row += InductanceNh[phase][j] / NormNh * error;
        if (error < 0.0) error = -error;
        // Window mean rounding and its table, error rounding and reciprocal, then the Q1.15
        // rounding of the coefficient
        spread += weight * (1.25 + 0.5 + (error + 1.0) / 32768.0) + error / 65536.0;
      end
    end
    spread += 0.5;
  endfunction

  // Floating-point step of a row in trim LSBs, the row result plus the weighted change since the
  // phase's last row, and the bound of the fixed-point step
  function automatic void float_step(int phase, output real step, output real bound);
    real row;
    real spread;
    real scale;
    float_row(phase, row, spread);
    scale = real'(cfg_i.gain) / real'(1 << cfg_i.gain_shift) / FracScale;
    step = (row + PropWeight * (row - last_row[phase])) * scale;
    bound = ((PropWeight + 1.0) * spread + PropWeight * last_spread[phase]) * scale + 0.5 / FracScale;
  endfunction

  // Remember the row result of a written row for the next row of its phase
  function automatic void float_last(int phase);
    float_row(phase, last_row[phase], last_spread[phase]);
  endfunction

  // Integrate one written row in floating point: every trim of the set loses the set mean and
  // gains a share of the step, and the row's own trim also loses the whole step
  function automatic void float_integrate(int phase, int mask);
    real step;
    real bound;
    real mean;
    int  count;
    float_step(phase, step, bound);
    mean  = 0.0;
    count = 0;
    for (int j = 0; j < NumPhases; j++) begin
      if (mask >> j & 1) begin
        mean += matrix_float_trim[j];
        count++;
      end
    end
    mean = mean / real'(count);
    for (int j = 0; j < NumPhases; j++) begin
      if (mask >> j & 1) begin
        matrix_float_trim[j] += step / real'(count) - mean;
        if (j == phase) matrix_float_trim[j] -= step;
        if (matrix_float_trim[j] > real'(matrix_limit)) matrix_float_trim[j] = real'(matrix_limit);
        if (matrix_float_trim[j] < -real'(matrix_limit))
          matrix_float_trim[j] = -real'(matrix_limit);
      end
    end
    matrix_float_rows++;
  endfunction

  // Largest distance between the fixed-point integrators and the floating-point trims of a set,
  // each taken from its own set mean
  function automatic real float_distance(int mask);
    real fixed_mean;
    real float_mean;
    real worst;
    int  count;
    fixed_mean = 0.0;
    float_mean = 0.0;
    count = 0;
    for (int j = 0; j < NumPhases; j++) begin
      if (mask >> j & 1) begin
        fixed_mean += real'(integ_i[j]) / FracScale;
        float_mean += matrix_float_trim[j];
        count++;
      end
    end
    if (count == 0) return 0.0;
    fixed_mean = fixed_mean / real'(count);
    float_mean = float_mean / real'(count);
    worst = 0.0;
    for (int j = 0; j < NumPhases; j++) begin
      if (mask >> j & 1) begin
        real distance;
        distance = (real'(integ_i[j]) / FracScale - fixed_mean) - (matrix_float_trim[j] - float_mean);
        if (distance < 0.0) distance = -distance;
        if (distance > worst) worst = distance;
      end
    end
    return worst;
  endfunction

  // Window of every clean before-sample of each phase from the sample after its last peak
  // through its next peak, as real means
  real           window_total        [NumPhases];
  int            window_count        [NumPhases];
  bit            window_spoiled      [NumPhases];
  bit            took                [NumPhases];

  // Row written in the clock before, with the integrators before it
  logic          written_q = 1'b0;
  logic          written_keep = 1'b0;
  int            written_phase;
  int            written_mask;
  matrix_integ_t integ_before        [NumPhases];

  // Compare every written row with the floating-point step and check the sum of its set
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (sums[k]) sums[k] = 0.0;
      foreach (window_spoiled[k]) window_spoiled[k] = 1'b1;
      foreach (last_row[k]) last_row[k] = 0.0;
      foreach (last_spread[k]) last_spread[k] = 0.0;
      written_q = 1'b0;
    end else begin
      if (written_q) begin
        int other;
        longint total;
        int count;
        bit clamped;
        real fixed;
        real expected;
        real bound;
        real deviation;
        other   = -1;
        total   = 0;
        count   = 0;
        clamped = 1'b0;
        for (int j = 0; j < NumPhases; j++) begin
          if (written_mask >> j & 1) begin
            total += longint'(integ_i[j]);
            count++;
            if (longint'(integ_i[j]) >= longint'(matrix_limit) * (1 << TrimFracW) ||
                longint'(integ_i[j]) <= -longint'(matrix_limit) * (1 << TrimFracW))
              clamped = 1'b1;
            if (j != written_phase && other < 0) other = j;
          end
        end
        if (!clamped && other >= 0 && active_i == phase_mask_t'(written_mask) && cfg_i.enable &&
            !pause_i) begin
          // Every other trim moves by the mean alone, the row's own trim also by its step
          fixed = real'((longint'(integ_i[other]) - longint'(integ_before[other])) -
                        (longint'(integ_i[written_phase]) - longint'(integ_before[written_phase]))) /
              FracScale;
          float_step(written_phase, expected, bound);
          deviation = fixed - expected;
          matrix_steps++;
          matrix_drift[written_phase] += deviation;
          if (deviation < 0.0) deviation = -deviation;
          if (deviation > matrix_step_worst) matrix_step_worst = deviation;
          if (deviation > bound) begin
            matrix_outside++;
            if (deviation - bound > matrix_excess) matrix_excess = deviation - bound;
          end
          // The set sums to within N of zero
          if (total < -count || total > count) matrix_sum_outside++;
          if (total > matrix_sum_worst) matrix_sum_worst = int'(total);
          if (-total > matrix_sum_worst) matrix_sum_worst = int'(-total);
        end

        // Mirror the written row in floating point
        if (matrix_float_watch) begin
          if (active_i == phase_mask_t'(written_mask) && cfg_i.enable && !pause_i) begin
            real distance;
            float_integrate(written_phase, written_mask);
            distance = float_distance(written_mask);
            if (distance > matrix_float_worst) matrix_float_worst = distance;
          end else begin
            matrix_float_skipped++;
          end
        end

        // The row result of a written row weighs in the next row of its phase
        if (written_keep) float_last(written_phase);
      end

      // Rows of a phase start from zero while it is inactive or balancing is off
      for (int k = 0; k < NumPhases; k++) begin
        if (!active_i[k] || !cfg_i.enable) begin
          last_row[k] = 0.0;
          last_spread[k] = 0.0;
        end
      end
      written_q = row_write_i;
      written_keep = cfg_i.enable && active_i[row_phase_i];
      written_phase = int'(row_phase_i);
      written_mask = int'(row_mask_i);
      foreach (integ_before[k]) integ_before[k] = integ_i[k];
      foreach (matrix_trim[k]) matrix_trim[k] = trim_o[k];
      foreach (matrix_integ[k]) matrix_integ[k] = real'(integ_i[k]) / FracScale;
      if (matrix_float_watch) begin
        foreach (matrix_trim[k]) begin
          if (int'(trim_o[k]) < matrix_trim_low[k]) matrix_trim_low[k] = int'(trim_o[k]);
          if (int'(trim_o[k]) > matrix_trim_high[k]) matrix_trim_high[k] = int'(trim_o[k]);
        end
      end
      for (int k = 0; k < NumPhases; k++) begin
        if (codes_i.valid && !codes_i.after_edge) begin
          if (codes_i.clean[k]) begin
            window_total[k] += real'(codes_i.code[k]);
            window_count[k]++;
          end else begin
            window_spoiled[k] = 1'b1;
          end
        end
      end
      foreach (took[k]) took[k] = 1'b0;
      for (int k = 0; k < NumPhases; k++) begin
        if (current_i[k].valid) begin
          if (!window_spoiled[k] && window_count[k] > 0) begin
            took[k] = 1'b1;
            sums[k] = 2.0 * window_total[k] / real'(window_count[k]);
            matrix_windows++;
            if (matrix_mean_watch && !current_i[k].valley_tainted &&
                !current_i[k].peak_tainted) begin
              matrix_window_mean_sum[k] += sums[k] / 2.0;
              matrix_midpoint_sum[k] +=
                  (real'(current_i[k].valley) + real'(current_i[k].peak)) / 2.0;
              matrix_mean_count[k]++;
            end
          end
          window_total[k]   = 0.0;
          window_count[k]   = 0;
          window_spoiled[k] = 1'b0;
        end
      end
      for (int k = 0; k < NumPhases; k++) begin
        if (took[k] && active_i[k]) begin
          foreach (sums[j]) snapshot[k][j] = sums[j];
          snapshot_mask[k] = int'(active_i);
        end
      end
      matrix_late += $countones(late_o);
      matrix_loads += load_i.valid;
      if (load_i.valid) matrix_bank_requested = load_i.bank;
      matrix_ready_now = ready_o;
      matrix_reloads += reload_i;
      matrix_reads += store_o.valid && !store_o.write;
      matrix_answers += store_i.valid;
      if (store_i.valid && store_i.data != '0) matrix_nonzero++;
      matrix_ready_clocks += ready_o;
      matrix_pause_clocks += pause_i;
      matrix_enable_clocks += cfg_i.enable;
      for (int k = 0; k < NumPhases; k++)
      matrix_clean += current_i[k].valid && !current_i[k].valley_tainted &&
            !current_i[k].peak_tainted;
    end
  end

  // Check the first bank request after reset
  //
  // Phase management is off after reset, so the first request goes out in clock 2 and names the
  // active mask of clock 1. The count is cleared asynchronously to also catch a reset pulse
  // that no clock edge samples.
  int          reset_clocks = 2;
  phase_mask_t reset_active;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_clocks = 0;
    end else if (reset_clocks < 2) begin
      reset_clocks++;
      if (reset_clocks == 1) begin
        reset_active = active_i;
        if (load_i.valid) $error("bank request in the first clock out of reset");
      end else if (!load_i.valid) begin
        $error("no bank request in the second clock out of reset");
      end else if (load_i.bank != reset_active) begin
        $error("first bank request after reset names bank %0d, active mask %0d", load_i.bank,
               reset_active);
      end
    end
  end

  initial matrix_observers++;

endmodule
