// Balancing matrix observer

module tb_top_obs_matrix
  import qd_pkg::*;
  import tb_top_phase_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input cfg_matrix_t                      cfg_i,
    input phase_mask_t                      active_i,
    input logic                             pause_i,
    input bank_load_t                       load_i,
    input logic                             reload_i,
    input store_req_t                       store_o,
    input store_rsp_t                       store_i,
    input logic                             ready_o,
    input phase_current_t [NumPhases-1:0]   current_i,
    input trim_t          [NumPhases-1:0]   trim_o,
    input phase_mask_t                      late_o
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

  int  sums    [NumPhases];
  int  snapshot[NumPhases][NumPhases];
  int  snapshot_mask[NumPhases];
  real expected_step[NumPhases];

  // Floating-point step of a row from a snapshot of the sums
  function automatic real float_step(int phase);
    real mean;
    real row;
    int  count;
    count = 0;
    mean  = 0.0;
    for (int j = 0; j < NumPhases; j++) begin
      if (snapshot_mask[phase] >> j & 1) begin
        mean += real'(snapshot[phase][j]);
        count++;
      end
    end
    if (count == 0) return 0.0;
    mean = mean / real'(count);
    row  = 0.0;
    for (int j = 0; j < NumPhases; j++) begin
      if (snapshot_mask[phase] >> j & 1)
        row += InductanceNh[phase][j] / NormNh * (real'(snapshot[phase][j]) - mean);
    end
    return row * real'(cfg_i.gain) / real'(1 << cfg_i.gain_shift);
  endfunction

  // Follow the clean samples and compare every trim step with the floating-point step
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (sums[k]) sums[k] = 0;
    end else begin
      for (int k = 0; k < NumPhases; k++) begin
        if (trim_o[k] != matrix_trim[k]) begin
          real fixed;
          real deviation;
          fixed = real'(int'(trim_o[k]) - int'(matrix_trim[k]));
          deviation = fixed + float_step(k);
          if (active_i[k] && cfg_i.enable && !pause_i && int'(trim_o[k]) != matrix_limit &&
              int'(trim_o[k]) != -matrix_limit) begin
            matrix_steps++;
            matrix_drift[k] += deviation;
            if (deviation < 0.0) deviation = -deviation;
            if (deviation > matrix_step_worst) matrix_step_worst = deviation;
          end
          matrix_trim[k] = trim_o[k];
        end
      end
      for (int k = 0; k < NumPhases; k++) begin
        if (current_i[k].valid && !current_i[k].valley_tainted && !current_i[k].peak_tainted)
          sums[k] = int'(current_i[k].valley) + int'(current_i[k].peak);
      end
      for (int k = 0; k < NumPhases; k++) begin
        if (current_i[k].valid && !current_i[k].valley_tainted && !current_i[k].peak_tainted &&
            active_i[k]) begin
          foreach (sums[j]) snapshot[k][j] = sums[j];
          snapshot_mask[k] = int'(active_i);
        end
      end
      matrix_late += $countones(late_o);
      matrix_loads += load_i.valid;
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

  initial matrix_observers++;

endmodule
