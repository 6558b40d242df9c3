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
  import "DPI-C" function void qd_dpi_comp_reset(input int unit_index);
  import "DPI-C" function void qd_dpi_comp_coef(
    input int unit_index,
    input int bank,
    input int index,
    input int value
  );
  import "DPI-C" function longint qd_dpi_comp_clock(
    input int unit_index,
    input int sample_valid,
    input int code,
    input int tag,
    input int vref,
    input int preload_valid,
    input int preload_duty,
    input int preload_error,
    input int hold_swap,
    input int freeze,
    input int bank_sel,
    input int duty_min,
    input int duty_max
  );

  localparam int Instance = 0;

  bit        in_reset = 1'b1;
  longint    expected;
  cfg_comp_t cfg_q;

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

  // Compare the outputs of this clock with the model, then advance it with the inputs
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      in_reset = 1'b1;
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
        if (duty_o.valid === 1'b1) comp_last_duty = int'(duty_o.duty);
        if (comp_log && duty_o.valid === 1'b1) comp_duties.push_back(int'(duty_o.duty));
      end
      comp_vref = int'(vref_i);
      if (cfg_i !== cfg_q) begin
        load_coefficients(cfg_i);
        cfg_q = cfg_i;
      end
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
