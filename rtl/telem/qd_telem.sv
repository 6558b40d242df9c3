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
  localparam int unsigned QuarterEnergyW = TelemEnergyW / 4;
  localparam int unsigned SplitW = TelemItotW / 2;
  localparam int unsigned LowPartW = VoutCodeW + SplitW;
  localparam int unsigned HighPartW = VoutCodeW + 1 + TelemItotW - SplitW;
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
  typedef struct packed {
    logic [TelemItotW-1:0] sum;
    logic [TelemItotW-1:0] carry;
  } carry_save_t;

  function automatic carry_save_t compress(logic [TelemItotW-1:0] a, logic [TelemItotW-1:0] b,
                                           logic [TelemItotW-1:0] c);
    logic [TelemItotW-2:0] majority;
    majority = (a[TelemItotW-2:0] & b[TelemItotW-2:0]) | (a[TelemItotW-2:0] & c[TelemItotW-2:0]) |
        (b[TelemItotW-2:0] & c[TelemItotW-2:0]);
    return '{sum: a ^ b ^ c, carry: {majority, 1'b0}};
  endfunction

  logic        [TelemItotW-1:0] total_term   [NumPhases];
  carry_save_t                  total_first;
  carry_save_t                  total_second;
  carry_save_t                  total_third;
  carry_save_t                  total_fourth;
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

  // Reduce the six terms in carry-save form and add once at the end, so
  // that one carry chain is left in the clock
  if (NumPhases != 6) begin : gen_phase_count_error
    $error("qd_telem sums exactly six phases");
  end

  always_comb begin
    for (int phase = 0; phase < NumPhases; phase++) begin
      total_term[phase] = total_mask_q[phase] ? TelemItotW'($signed(phase_last[phase])) : '0;
    end
  end

  assign total_first  = compress(total_term[0], total_term[1], total_term[2]);
  assign total_second = compress(total_term[3], total_term[4], total_term[5]);
  assign total_third  = compress(total_first.sum, total_first.carry, total_second.sum);
  assign total_fourth = compress(total_third.sum, total_third.carry, total_second.carry);
  assign total        = total_fourth.sum + total_fourth.carry;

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

  // Energy, one term per master period. The product is formed as partial
  // products of the two halves of the total current. The next clock adds
  // both to the low word, with the upper half of the sum kept for both
  // carries out of the lower half, and the last clock picks the upper half
  // and steps the high word. No stage then carries across a whole word.
  // This relies on master_start pulses being at least three clocks apart.
  logic        [         LowPartW-1:0]                     low_part_q;
  logic signed [        HighPartW-1:0]                     high_part_q;
  logic signed [          VoutCodeW:0]                     vout_signed;
  logic        [           SplitW-1:0]                     total_low;
  logic signed [TelemItotW-SplitW-1:0]                     total_high;
  logic                                                    product_valid_q;
  logic        [      HalfEnergyW-1:0]                     energy_lo_q;
  logic        [      HalfEnergyW-1:0]                     energy_hi_q;
  logic        [      HalfEnergyW-1:0]                     low_term;
  logic        [      HalfEnergyW-1:0]                     high_term;
  logic        [      HalfEnergyW-1:0]                     partial_sum;
  logic        [      HalfEnergyW-1:0]                     partial_carry;
  logic                                                    top_carry;
  logic        [     QuarterEnergyW:0]                     lower_sum;
  logic        [                  1:0][  QuarterEnergyW:0] upper_sum;
  logic        [   QuarterEnergyW-1:0]                     lower_q;
  logic                                                    lower_carry_q;
  logic        [                  1:0][QuarterEnergyW-1:0] upper_q;
  logic        [                  1:0]                     upper_carry_q;
  logic                                                    top_carry_q;
  logic                                                    negative_q;
  logic                                                    sum_valid_q;
  logic                                                    word_carry;
  logic                                                    hi_increment;
  logic                                                    hi_decrement;

  // Plain product for the check below
  logic signed [         ProductW-1:0]                     product_check;
  assign product_check = ProductW'(vout_signed) * ProductW'($signed(total_last_q));

  assign vout_signed = {1'b0, vout_last_q};
  assign total_low = total_last_q[SplitW-1:0];
  assign total_high = total_last_q[TelemItotW-1:SplitW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_part_q      <= '0;
      high_part_q     <= '0;
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= timebase_i.master_start;
      if (timebase_i.master_start) begin
        low_part_q  <= LowPartW'(vout_last_q) * LowPartW'(total_low);
        high_part_q <= HighPartW'(vout_signed) * HighPartW'(total_high);
      end
    end
  end

  // Reduce the low word and both partial products to two terms
  assign low_term = HalfEnergyW'(low_part_q);
  assign high_term = HalfEnergyW'(high_part_q) << SplitW;
  assign partial_sum = energy_lo_q ^ low_term ^ high_term;
  assign partial_carry = {
    (energy_lo_q[HalfEnergyW-2:0] & low_term[HalfEnergyW-2:0]) |
    (energy_lo_q[HalfEnergyW-2:0] & high_term[HalfEnergyW-2:0]) |
    (low_term[HalfEnergyW-2:0] & high_term[HalfEnergyW-2:0]),
    1'b0
  };
  assign top_carry = (energy_lo_q[HalfEnergyW-1] & low_term[HalfEnergyW-1]) |
      (energy_lo_q[HalfEnergyW-1] & high_term[HalfEnergyW-1]) |
      (low_term[HalfEnergyW-1] & high_term[HalfEnergyW-1]);

  // Add the lower half, and the upper half for both carries
  assign lower_sum = {1'b0, partial_sum[QuarterEnergyW-1:0]} +
      {1'b0, partial_carry[QuarterEnergyW-1:0]};

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      upper_sum[c] = {1'b0, partial_sum[HalfEnergyW-1:QuarterEnergyW]} +
          {1'b0, partial_carry[HalfEnergyW-1:QuarterEnergyW]} + (QuarterEnergyW + 1)'(c);
    end
  end

  // Carry into the high word, and the sign extension of a negative product
  assign word_carry   = upper_carry_q[lower_carry_q] | top_carry_q;
  assign hi_increment = word_carry && !negative_q;
  assign hi_decrement = negative_q && !word_carry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lower_q       <= '0;
      lower_carry_q <= 1'b0;
      upper_q       <= '0;
      upper_carry_q <= '0;
      top_carry_q   <= 1'b0;
      negative_q    <= 1'b0;
      sum_valid_q   <= 1'b0;
      energy_lo_q   <= '0;
      energy_hi_q   <= '0;
    end else begin
      sum_valid_q <= product_valid_q;
      if (product_valid_q) begin
        {lower_carry_q, lower_q} <= lower_sum;
        for (int c = 0; c < 2; c++) begin
          {upper_carry_q[c], upper_q[c]} <= upper_sum[c];
        end
        top_carry_q <= top_carry;
        negative_q  <= high_part_q[HighPartW-1];
      end
      if (sum_valid_q) begin
        energy_lo_q <= {upper_q[lower_carry_q], lower_q};
        if (hi_increment) begin
          energy_hi_q <= energy_hi_q + HalfEnergyW'(1);
        end else if (hi_decrement) begin
          energy_hi_q <= energy_hi_q - HalfEnergyW'(1);
        end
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
  `QD_ASSERT_IMPL(MasterStartApart_A, product_valid_q || sum_valid_q, !timebase_i.master_start)
  `QD_ASSERT_IMPL(SingleWordCarry_A, sum_valid_q, !(upper_carry_q[lower_carry_q] && top_carry_q))
  `QD_ASSERT(EnergyExact_A, timebase_i.master_start |-> ##3 (telem_o.energy == $past
                            (telem_o.energy, 3) + TelemEnergyW'($past(product_check, 3))))

endmodule
