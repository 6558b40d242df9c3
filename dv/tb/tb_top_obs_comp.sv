// Compensator observer, clock-exact against the reference model

module tb_top_obs_comp
  import qd_pkg::*;
  import tb_top_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input cfg_comp_t           cfg_i,
    input ref_t                vref_i,
    input logic                follow_i,
    input duty_t               duty_min_i,
    input duty_t               duty_max_i,
    input aux_code_t           vin_low_i,
    input vout_sample_t        sample_i,
    input aux_sample_t         aux_i,
    input logic                vin_hold_i,
    input preload_t            preload_i,
    input logic                hold_swap_i,
    input logic                freeze_i,
    input logic                pin_i,
    input duty_t               pin_duty_i,
    input duty_word_t          duty_o,
    input logic                duty_preload_o,
    input duty_word_t          scaled_duty_o,
    input logic                input_limited_o,
    input logic         [16:0] vin_gain_o,
    input logic                bank_o
);
  `include "qd_model_dpi.svh"

  localparam int Instance = 0;

  bit        in_reset = 1'b1;
  longint    expected;
  cfg_comp_t cfg_q;

  // Feed-forward outputs of the model for this clock
  bit        expected_scaled_valid = 1'b0;
  int        expected_scaled_duty = 0;
  int        expected_scaled_tag = 0;
  bit        expected_limited = 1'b0;
  int        expected_gain = 65536;
  bit        pin_q = 1'b0;

  // Accepted sample in flight, for the transaction record
  ref_t      vref_before = '0;
  bit        follow_before = 1'b0;
  ref_t      record_vref;
  bit        record_follow;
  int        record_code;
  bit        record_preload;

  // Load the coefficients of both banks into the model
  function automatic void load_coefficients(cfg_comp_t cfg);
    comp_bank_t banks[2];
    banks[0] = cfg.bank0;
    banks[1] = cfg.bank1;
    for (int b = 0; b < 2; b++) begin
      qd_dpi_comp_coef(Instance, b, 0, int'(banks[b].b0));
      qd_dpi_comp_coef(Instance, b, 1, int'(banks[b].b1));
      qd_dpi_comp_coef(Instance, b, 2, int'(banks[b].b2));
      qd_dpi_comp_coef(Instance, b, 3, int'(banks[b].b3));
      qd_dpi_comp_coef(Instance, b, 4, int'(banks[b].a1));
      qd_dpi_comp_coef(Instance, b, 5, int'(banks[b].a2));
      qd_dpi_comp_coef(Instance, b, 6, int'(banks[b].a3));
    end
  endfunction

  // Record each accepted sample with what the filter needs, and the duty word it gave. The
  // record holds the reference of the clock before the sample, as the filter uses it.
  function automatic void record_transaction();
    if (sample_i.valid === 1'b1) begin
      record_code   = int'(sample_i.code);
      record_vref   = vref_before;
      record_follow = follow_before;
      if (comp_log) begin
        comp_sample_at.push_back(cycle);
        comp_sample_code.push_back(int'(sample_i.code));
      end
    end
    if (preload_i.valid === 1'b1 || cfg_i.bank_sel !== bank_o) record_preload = 1'b1;
    if (float_record != 0 && duty_o.valid === 1'b1) begin
      $fwrite(float_record, "sample %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, duty_o.tag,
              record_code, record_vref, freeze_i, duty_min_i, duty_max_i, duty_o.duty,
              record_preload, record_follow);
      record_preload = 1'b0;
    end

    // The replay runs its own Vin filter on the auxiliary stream and scales u in reals
    if (float_record != 0 && aux_i.valid === 1'b1)
      $fwrite(
          float_record,
          "aux %0d %0d %0d %0d %0d %0d %0d\n",
          cycle,
          aux_i.chan,
          aux_i.code,
          aux_i.tainted,
          vin_hold_i,
          cfg_i.vin_jump,
          vin_low_i
      );
    if (float_record != 0 && scaled_duty_o.valid === 1'b1)
      $fwrite(float_record, "scaled %0d %0d %0d\n", cycle, scaled_duty_o.tag, scaled_duty_o.duty);
    if (float_record != 0 && pin_i !== pin_q) $fwrite(float_record, "pin %0d %0d\n", cycle, pin_i);
    pin_q = pin_i;
  endfunction

  // Compare the outputs of this clock with the model, then advance it with the inputs
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (!in_reset && float_record != 0) $fwrite(float_record, "reset %0d\n", cycle);
      in_reset = 1'b1;
      record_preload = 1'b0;
      vref_before = vref_i;
      follow_before = 1'b0;
    end else begin
      if (in_reset) begin
        qd_dpi_comp_reset(Instance);
        expected = 0;
        in_reset = 1'b0;
        load_coefficients(cfg_i);
        cfg_q = cfg_i;
      end else if (comp_check) begin
        bit valid;
        logic [15:0] duty;
        logic [7:0] tag;
        valid = expected[0];
        duty  = expected[31:16];
        tag   = expected[15:8];
        if (scaled_duty_o.valid !== expected_scaled_valid ||
            (expected_scaled_valid && (int'(scaled_duty_o.duty) != expected_scaled_duty ||
                                       int'(scaled_duty_o.tag) != expected_scaled_tag)) ||
            input_limited_o !== expected_limited || int'(vin_gain_o) != expected_gain) begin
          comp_errors++;
          error($sformatf(
                "qd_comp clock %0d: duty word %b %0d tag %0d, input limited %b, gain %0d, model %b %0d %0d %b %0d",
                cycle,
                scaled_duty_o.valid,
                scaled_duty_o.duty,
                scaled_duty_o.tag,
                input_limited_o,
                vin_gain_o,
                expected_scaled_valid,
                expected_scaled_duty,
                expected_scaled_tag,
                expected_limited,
                expected_gain
                ));
        end
        if (expected_scaled_valid) comp_last_word = int'(scaled_duty_o.duty);
        if (duty_o.valid !== valid || (valid && (duty_o.duty !== duty || duty_o.tag !== tag ||
            duty_preload_o !== expected[1])) || bank_o !== expected[2]) begin
          comp_errors++;
          error($sformatf(
                "qd_comp clock %0d: valid %b duty %0d tag %0d preload %b bank %b, model %b %0d %0d %b %b",
                cycle,
                duty_o.valid,
                duty_o.duty,
                duty_o.tag,
                duty_preload_o,
                bank_o,
                valid,
                duty,
                tag,
                expected[1],
                expected[2]
                ));
        end
        if (valid) comp_words++;
        record_transaction();
        if (duty_o.valid === 1'b1) comp_last_duty = int'(duty_o.duty);
        if (comp_log && duty_o.valid === 1'b1) comp_duties.push_back(int'(duty_o.duty));
      end
      comp_vref = int'(vref_i);
      comp_input_limited = input_limited_o === 1'b1;
      comp_vin_gain = int'(vin_gain_o);
      if (cfg_i !== cfg_q) begin
        load_coefficients(cfg_i);
        cfg_q = cfg_i;
      end
      vref_before   = vref_i;
      follow_before = follow_i === 1'b1;
      qd_dpi_comp_follow(Instance, int'(follow_i === 1'b1));
      qd_dpi_comp_vin(Instance, int'(aux_i.valid), int'(aux_i.chan), int'(aux_i.code),
                      int'(aux_i.tainted), int'(vin_hold_i), int'(vin_low_i), int'(cfg_i.vin_jump),
                      int'(pin_i), int'(pin_duty_i));
      expected = qd_dpi_comp_clock(
        Instance,
        int'(sample_i.valid),
        int'(sample_i.code),
        int'(sample_i.tag),
        int'(vref_i),
        int'(preload_i.valid),
        int'(preload_i.duty),
        int'(preload_i.error),
        int'(hold_swap_i),
        int'(freeze_i),
        int'(cfg_i.bank_sel),
        int'(duty_min_i),
        int'(duty_max_i)
      );
      expected_scaled_valid = qd_dpi_comp_out(Instance, 0) != 0;
      expected_scaled_duty = qd_dpi_comp_out(Instance, 1);
      expected_scaled_tag = qd_dpi_comp_out(Instance, 2);
      expected_limited = qd_dpi_comp_out(Instance, 3) != 0;
      expected_gain = qd_dpi_comp_out(Instance, 4);
    end
  end

  initial comp_observers++;

endmodule
