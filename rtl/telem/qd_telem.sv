// Telemetry

`include "qd_assert.svh"

module qd_telem
  import qd_pkg::*;
#(
    parameter int unsigned IphZero = 512
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  cfg_telem_t                     cfg_i,
    input  timebase_t                      timebase_i,
    input  vout_sample_t                   vout_i,
    input  aux_sample_t                    aux_i,
    input  phase_current_t [NumPhases-1:0] iph_i,
    input  phase_mask_t                    active_mask_i,
    input  sample_event_t                  sample_event_i,
    input  phase_mask_t                    missed_i,
    input  logic                           transient_i,
    input  telem_clear_t                   clear_i,
    output telem_t                         telem_o
);

  localparam int unsigned IncW = 3;
  localparam int unsigned ProductW = VoutCodeW + 1 + TelemItotW;
  localparam int unsigned HalfEnergyW = TelemEnergyW / 2;
  localparam logic [TelemItotW-1:0] ItotMin = {1'b1, {(TelemItotW - 1) {1'b0}}};
  localparam logic [TelemItotW-1:0] ItotMax = {1'b0, {(TelemItotW - 1) {1'b1}}};

  logic unused_inputs;
  assign unused_inputs = ^{
    vout_i.tag,
    vout_i.substituted,
    vout_i.missing,
    timebase_i.now,
    timebase_i.period,
    timebase_i.master_index
  };

  // Vout, Vin and temperature filters
  logic vin_valid;
  logic temp_valid;

  assign vin_valid  = aux_i.valid && !aux_i.tainted && (aux_i.chan == AuxVin);
  assign temp_valid = aux_i.valid && !aux_i.tainted && (aux_i.chan == AuxTemp);

  qd_telem_filter #(
      .SampleW(VoutCodeW),
      .Signed (1'b0)
  ) u_vout_filter (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .shift_i (cfg_i.filter_shift),
      .valid_i (vout_i.valid),
      .sample_i(vout_i.code),
      .value_o (telem_o.vout)
  );

  qd_telem_filter #(
      .SampleW(AuxCodeW),
      .Signed (1'b0)
  ) u_vin_filter (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .shift_i (cfg_i.filter_shift),
      .valid_i (vin_valid),
      .sample_i(aux_i.code),
      .value_o (telem_o.vin)
  );

  qd_telem_filter #(
      .SampleW(AuxCodeW),
      .Signed (1'b0)
  ) u_temp_filter (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .shift_i (cfg_i.filter_shift),
      .valid_i (temp_valid),
      .sample_i(aux_i.code),
      .value_o (telem_o.temp)
  );

  // Phase currents, twice the mean in codes
  phase_mask_t                 accept;
  logic        [TelemIphW-1:0] phase_sample [NumPhases];
  logic        [TelemIphW-1:0] phase_last   [NumPhases];
  logic                        total_form_q;
  phase_mask_t                 total_mask_q;

  for (genvar phase = 0; phase < NumPhases; phase++) begin : gen_phase
    assign accept[phase] = iph_i[phase].valid && !iph_i[phase].valley_tainted &&
                           !iph_i[phase].peak_tainted;
    assign phase_sample[phase] = TelemIphW'(TelemIphW'(iph_i[phase].valley) +
                                            TelemIphW'(iph_i[phase].peak) -
                                            TelemIphW'(2 * IphZero));

    logic [TelemIphW-1:0] last_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_q <= '0;
      end else if (accept[phase]) begin
        last_q <= phase_sample[phase];
      end
    end

    assign phase_last[phase] = last_q;

    qd_telem_filter #(
        .SampleW(TelemIphW),
        .Signed (1'b1)
    ) u_phase_filter (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .shift_i (cfg_i.filter_shift),
        .valid_i (accept[phase]),
        .sample_i(phase_sample[phase]),
        .value_o (telem_o.iph[phase])
    );
  end

  // Total over the active phases, one clock after acceptance
  logic signed [TelemItotW-1:0] total;
  logic        [TelemItotW-1:0] total_last_q;
  logic                         total_upd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_form_q <= 1'b0;
      total_mask_q <= '0;
    end else begin
      total_form_q <= |accept;
      if (|accept) begin
        total_mask_q <= active_mask_i;
      end
    end
  end

  always_comb begin
    total = '0;
    for (int phase = 0; phase < NumPhases; phase++) begin
      if (total_mask_q[phase]) begin
        total = total + TelemItotW'($signed(phase_last[phase]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_last_q <= '0;
      total_upd_q  <= 1'b0;
    end else begin
      total_upd_q <= total_form_q;
      if (total_form_q) begin
        total_last_q <= total;
      end
    end
  end

  qd_telem_filter #(
      .SampleW(TelemItotW),
      .Signed (1'b1)
  ) u_total_filter (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .shift_i (cfg_i.filter_shift),
      .valid_i (total_form_q),
      .sample_i(total),
      .value_o (telem_o.itotal)
  );

  // Minimum and maximum, restarted by a read
  vout_code_t                  vout_last_q;
  logic                        vout_upd_q;
  vout_code_t                  vout_min_q;
  vout_code_t                  vout_max_q;
  logic       [TelemItotW-1:0] itot_min_q;
  logic       [TelemItotW-1:0] itot_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vout_last_q <= '0;
      vout_upd_q  <= 1'b0;
    end else begin
      vout_upd_q <= vout_i.valid;
      if (vout_i.valid) begin
        vout_last_q <= vout_i.code;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vout_min_q <= '1;
      vout_max_q <= '0;
    end else if (clear_i.vout_minmax) begin
      vout_min_q <= vout_upd_q ? vout_last_q : '1;
      vout_max_q <= vout_upd_q ? vout_last_q : '0;
    end else if (vout_upd_q) begin
      if (vout_last_q < vout_min_q) begin
        vout_min_q <= vout_last_q;
      end
      if (vout_last_q > vout_max_q) begin
        vout_max_q <= vout_last_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itot_min_q <= ItotMax;
      itot_max_q <= ItotMin;
    end else if (clear_i.itot_minmax) begin
      itot_min_q <= total_upd_q ? total_last_q : ItotMax;
      itot_max_q <= total_upd_q ? total_last_q : ItotMin;
    end else if (total_upd_q) begin
      if ($signed(total_last_q) < $signed(itot_min_q)) begin
        itot_min_q <= total_last_q;
      end
      if ($signed(total_last_q) > $signed(itot_max_q)) begin
        itot_max_q <= total_last_q;
      end
    end
  end

  assign telem_o.vout_min = vout_min_q;
  assign telem_o.vout_max = vout_max_q;
  assign telem_o.itot_min = itot_min_q;
  assign telem_o.itot_max = itot_max_q;

  // Energy, one term per master period, carry registered between halves
  logic signed [    ProductW-1:0] product_q;
  logic                           product_valid_q;
  logic        [ HalfEnergyW-1:0] energy_lo_q;
  logic        [ HalfEnergyW-1:0] energy_hi_q;
  logic        [ HalfEnergyW-1:0] lo_sum_q;
  logic        [ HalfEnergyW-1:0] hi_term_q;
  logic                           carry_q;
  logic                           sum_valid_q;
  logic        [TelemEnergyW-1:0] product_wide;
  logic        [   HalfEnergyW:0] lo_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q       <= '0;
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= timebase_i.master_start;
      if (timebase_i.master_start) begin
        product_q <= $signed({1'b0, vout_last_q}) * $signed(total_last_q);
      end
    end
  end

  assign product_wide = TelemEnergyW'(product_q);
  assign lo_sum       = {1'b0, energy_lo_q} + {1'b0, product_wide[HalfEnergyW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lo_sum_q    <= '0;
      hi_term_q   <= '0;
      carry_q     <= 1'b0;
      sum_valid_q <= 1'b0;
      energy_lo_q <= '0;
      energy_hi_q <= '0;
    end else begin
      sum_valid_q <= product_valid_q;
      if (product_valid_q) begin
        lo_sum_q  <= lo_sum[HalfEnergyW-1:0];
        carry_q   <= lo_sum[HalfEnergyW];
        hi_term_q <= product_wide[TelemEnergyW-1:HalfEnergyW];
      end
      if (sum_valid_q) begin
        energy_lo_q <= lo_sum_q;
        energy_hi_q <= energy_hi_q + hi_term_q + HalfEnergyW'(carry_q);
      end
    end
  end

  assign telem_o.energy = {energy_hi_q, energy_lo_q};

  // Event counters
  logic                   primed_q;
  logic                   transient_q;
  phase_mask_t            active_mask_q;
  logic        [IncW-1:0] reject_inc;
  logic        [IncW-1:0] missed_inc;
  logic        [IncW-1:0] transient_inc;
  logic        [IncW-1:0] phase_change_inc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primed_q      <= 1'b0;
      transient_q   <= 1'b0;
      active_mask_q <= '0;
    end else begin
      primed_q      <= 1'b1;
      transient_q   <= transient_i;
      active_mask_q <= active_mask_i;
    end
  end

  assign reject_inc = IncW'(sample_event_i.vout_reject) + IncW'(sample_event_i.iph_reject) +
                      IncW'(sample_event_i.aux_reject);
  assign missed_inc = IncW'($countones(missed_i));
  assign transient_inc = IncW'(primed_q && transient_i && !transient_q);
  assign phase_change_inc = IncW'(primed_q && (active_mask_i != active_mask_q));

  qd_telem_count #(
      .IncW(IncW)
  ) u_reject_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (reject_inc),
      .count_o(telem_o.cnt_reject)
  );

  qd_telem_count #(
      .IncW(IncW)
  ) u_missed_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (missed_inc),
      .count_o(telem_o.cnt_missed)
  );

  qd_telem_count #(
      .IncW(IncW)
  ) u_transient_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (transient_inc),
      .count_o(telem_o.cnt_transient)
  );

  qd_telem_count #(
      .IncW(IncW)
  ) u_phase_change_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (phase_change_inc),
      .count_o(telem_o.cnt_phase_change)
  );

  qd_telem_count #(
      .IncW(IncW)
  ) u_taint_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (IncW'(sample_event_i.vout_taint)),
      .count_o(telem_o.cnt_taint)
  );

  qd_telem_count #(
      .IncW(IncW)
  ) u_missing_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (IncW'(sample_event_i.vout_missing)),
      .count_o(telem_o.cnt_missing)
  );

  `QD_ASSERT_IMPL(VoutMinBelowMax_A, vout_max_q != '0 || vout_min_q != '1, vout_min_q <= vout_max_q)
  `QD_ASSERT_NEXT(EnergyOnlyAtMasterStart_A, !sum_valid_q, $stable(telem_o.energy))
  `QD_ASSERT_KNOWN(MasterStartKnown_A, timebase_i.master_start)

endmodule
