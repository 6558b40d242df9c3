// Compensator observer, clock-exact against the reference model

module tb_top_obs_comp
  import qd_pkg::*;
  import tb_top_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input cfg_comp_t    cfg_i,
    input ref_t         vref_i,
    input duty_t        duty_min_i,
    input duty_t        duty_max_i,
    input vout_sample_t sample_i,
    input preload_t     preload_i,
    input logic         hold_swap_i,
    input logic         freeze_i,
    input duty_word_t   duty_o,
    input logic         duty_preload_o,
    input logic         bank_o
);
  `include "qd_model_dpi.svh"

  localparam int Instance = 0;

  bit        in_reset = 1'b1;
  longint    expected;
  cfg_comp_t cfg_q;

  // Accepted sample in flight, for the transaction record
  ref_t      vref_before = '0;
  ref_t      record_vref;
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
      record_code = int'(sample_i.code);
      record_vref = vref_before;
      if (comp_log) begin
        comp_sample_at.push_back(cycle);
        comp_sample_code.push_back(int'(sample_i.code));
      end
    end
    if (preload_i.valid === 1'b1 || cfg_i.bank_sel !== bank_o) record_preload = 1'b1;
    if (float_record != 0 && duty_o.valid === 1'b1) begin
      $fwrite(float_record, "sample %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, duty_o.tag,
              record_code, record_vref, freeze_i, duty_min_i, duty_max_i, duty_o.duty,
              record_preload);
      record_preload = 1'b0;
    end
  endfunction

  // Compare the outputs of this clock with the model, then advance it with the inputs
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (!in_reset && float_record != 0) $fwrite(float_record, "reset %0d\n", cycle);
      in_reset = 1'b1;
      record_preload = 1'b0;
      vref_before = vref_i;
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
      if (cfg_i !== cfg_q) begin
        load_coefficients(cfg_i);
        cfg_q = cfg_i;
      end
      vref_before = vref_i;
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
    end
  end

  initial comp_observers++;

endmodule
