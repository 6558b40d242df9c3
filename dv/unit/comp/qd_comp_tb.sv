// Compensator unit testbench

module qd_comp_tb;
  import qd_pkg::*;

  `include "qd_model_dpi.svh"

  localparam int unsigned Spacing = 32;
  localparam int unsigned DutyMaxDefault = 45875;
  localparam int unsigned ScaledLatency = CompLatency;
  localparam int unsigned VinNominal = 3000;
  localparam int unsigned VinJumpDefault = 256;

  logic clk_i;
  logic rst_ni;
  cfg_comp_t cfg;
  ref_t vref;
  logic follow;
  duty_t duty_min;
  duty_t duty_max;
  vout_sample_t sample;
  preload_t preload;
  logic hold_swap;
  logic freeze;
  aux_sample_t aux;
  logic vin_hold;
  aux_code_t vin_low;
  logic pin;
  duty_t pin_duty;
  duty_word_t duty;
  logic duty_preload;
  duty_word_t scaled_duty;
  logic input_limited;
  logic [16:0] vin_gain;
  logic bank;

  qd_comp dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .vref_i         (vref),
      .follow_i       (follow),
      .duty_min_i     (duty_min),
      .duty_max_i     (duty_max),
      .vin_low_i      (vin_low),
      .sample_i       (sample),
      .aux_i          (aux),
      .vin_hold_i     (vin_hold),
      .preload_i      (preload),
      .hold_swap_i    (hold_swap),
      .freeze_i       (freeze),
      .pin_i          (pin),
      .pin_duty_i     (pin_duty),
      .duty_o         (duty),
      .duty_preload_o (duty_preload),
      .scaled_duty_o  (scaled_duty),
      .input_limited_o(input_limited),
      .vin_gain_o     (vin_gain),
      .bank_o         (bank)
  );

  // Clock
  initial clk_i = 1'b0;
  always #1 clk_i = ~clk_i;

  // Test bookkeeping
  longint cycle = 0;
  logic reset_seen = 1'b0;
  int checks = 0;
  int errors = 0;
  int tests_passed = 0;
  int tests_failed = 0;
  string test_name = "";

  // Expected outputs of the current clock
  logic exp_valid = 1'b0;
  logic exp_preload = 1'b0;
  logic exp_bank = 1'b0;
  int exp_tag = 0;
  int exp_duty = 0;
  logic exp_scaled_valid = 1'b0;
  int exp_scaled_duty = 0;
  int exp_scaled_tag = 0;
  logic exp_limited = 1'b0;
  int exp_gain = 65536;

  // Feed-forward registers of the model in the present clock
  int model_vin_used = 3000;
  int model_ratio = 65536;
  int model_u_max = 0;

  // Second model instance, held on one bank to predict a word without a swap
  logic shadow_hold = 1'b0;
  logic shadow_bank_sel = 1'b0;
  logic shadow_valid = 1'b0;
  logic shadow_bank = 1'b0;
  int shadow_duty = 0;
  int shadow_word = 0;

  // Accepted sample clocks, for the latency checks
  longint accept_queue[$];
  longint scaled_queue[$];
  longint last_sent = -1000;

  // Error window rebuilt from the rules of the compensator document, newest code first
  int window_codes[$];
  longint window_last_accept = -1000;
  int vref_before = 0;
  logic error_pending = 1'b0;
  int error_expected = 0;

  // Latest duty words seen, for the property checks
  int word_count = 0;
  int last_word = 0;
  int last_word_tag = 0;
  logic last_word_preload = 1'b0;
  int word_history[$];
  int scaled_count = 0;
  int last_scaled = 0;
  int last_scaled_tag = 0;
  logic last_limited = 1'b0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("  MISMATCH %s at clock %0d: %s", test_name, cycle, what);
  endfunction

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  // Window error of a sample with this code and the reference of the clock before, before the
  // dead band and not saturated
  function automatic longint window_error_wide(int code, int vref_value);
    longint total;
    total = (window_codes.size() == 0) ? 12 * longint'(code) : longint'(code);
    foreach (window_codes[i]) total += longint'(window_codes[i]);
    return (12 * longint'(vref_value) - 256 * total) >>> 3;
  endfunction

  function automatic int saturate_error(longint value);
    if (value > 131071) return 131071;
    if (value < -131072) return -131072;
    return int'(value);
  endfunction

  // Part of an error outside the dead band of half a code
  function automatic longint dead_band(longint value);
    if (value > 192) return value - 192;
    if (value < -192) return value + 192;
    return 0;
  endfunction

  // Window error as a preload passes it
  function automatic int window_error(int code, int vref_value);
    return saturate_error(window_error_wide(code, vref_value));
  endfunction

  // Error that enters the filter
  function automatic int filter_error(int code, int vref_value);
    return saturate_error(dead_band(window_error_wide(code, vref_value)));
  endfunction

  // Shift a code in, the first one after reset fills the window
  function automatic void window_push(int code);
    if (window_codes.size() == 0) begin
      repeat (11) window_codes.push_front(code);
    end else begin
      window_codes.push_front(code);
      void'(window_codes.pop_back());
    end
  endfunction

  // Error that the next sample with this code will get at the present reference
  function automatic int next_error(int code);
    return window_error(code, int'(vref));
  endfunction

  function automatic int coef_value(comp_bank_t values, int index);
    case (index)
      0: return int'(values.b0);
      1: return int'(values.b1);
      2: return int'(values.b2);
      3: return int'(values.b3);
      4: return int'(values.a1);
      5: return int'(values.a2);
      default: return int'(values.a3);
    endcase
  endfunction

  // Compare with the model and step it every clock
  always @(posedge clk_i) begin
    longint result;
    longint shadow_result;

    cycle <= cycle + 1;
    if (!rst_ni) begin
      qd_dpi_comp_reset(0);
      qd_dpi_comp_reset(1);
      shadow_valid <= 1'b0;
      shadow_bank  <= 1'b0;
      shadow_duty  <= 0;
      if (reset_seen) begin
        check(
            duty == '0 && duty_preload == 1'b0 && bank == 1'b0 && scaled_duty == '0 &&
              input_limited == 1'b0,
            "outputs not 0 in reset");
        check(vin_gain == 17'd65536, $sformatf("vin_gain_o %0d in reset", vin_gain));
      end
      reset_seen <= 1'b1;
      window_codes.delete();
      window_last_accept = -1000;
      error_pending = 1'b0;
      exp_valid <= 1'b0;
      exp_preload <= 1'b0;
      exp_bank <= 1'b0;
      exp_tag <= 0;
      exp_duty <= 0;
      exp_scaled_valid <= 1'b0;
      exp_scaled_duty <= 0;
      exp_scaled_tag <= 0;
      exp_limited <= 1'b0;
      exp_gain <= 65536;
      accept_queue.delete();
      scaled_queue.delete();
    end else begin
      // compare this clock
      check(duty.valid == exp_valid, $sformatf("valid %0b expected %0b", duty.valid, exp_valid));
      check(int'(duty.duty) == exp_duty, $sformatf("duty %0d expected %0d", duty.duty, exp_duty));
      check(int'(duty.tag) == exp_tag, $sformatf("tag %0d expected %0d", duty.tag, exp_tag));
      check(duty_preload == exp_preload, $sformatf(
            "duty_preload %0b expected %0b", duty_preload, exp_preload));
      check(bank == exp_bank, $sformatf("bank %0b expected %0b", bank, exp_bank));
      check(scaled_duty.valid == exp_scaled_valid, $sformatf(
            "scaled valid %0b expected %0b", scaled_duty.valid, exp_scaled_valid));
      check(int'(scaled_duty.duty) == exp_scaled_duty, $sformatf(
            "duty word %0d expected %0d", scaled_duty.duty, exp_scaled_duty));
      check(int'(scaled_duty.tag) == exp_scaled_tag, $sformatf(
            "duty word tag %0d expected %0d", scaled_duty.tag, exp_scaled_tag));
      check(input_limited == exp_limited, $sformatf(
            "input_limited %0b expected %0b", input_limited, exp_limited));
      check(int'(vin_gain) == exp_gain, $sformatf("vin_gain %0d expected %0d", vin_gain, exp_gain));

      // measure the latency of every sample independently
      if (accept_queue.size() > 0 && accept_queue[0] == cycle - longint'(ControlLatency)) begin
        check(duty.valid, "no duty word 7 clocks after a sample");
        void'(accept_queue.pop_front());
      end else begin
        check(!duty.valid, "duty word without a sample 7 clocks earlier");
      end
      if (scaled_queue.size() > 0 && scaled_queue[0] == cycle - longint'(ScaledLatency)) begin
        check(scaled_duty.valid, "no duty word 10 clocks after a sample");
        void'(scaled_queue.pop_front());
      end else begin
        check(!scaled_duty.valid, "duty word without a sample 10 clocks earlier");
      end
      if (sample.valid) begin
        accept_queue.push_back(cycle);
        scaled_queue.push_back(cycle);
      end

      // check the error of the sample accepted one clock earlier against the window
      if (error_pending) begin
        check(int'(dut.error_q) == error_expected, $sformatf(
              "filter error %0d expected %0d", dut.error_q, error_expected));
      end
      error_pending = 1'b0;
      if (sample.valid && cycle - window_last_accept >= longint'(Spacing)) begin
        error_expected = filter_error(int'(sample.code), vref_before);
        window_push(int'(sample.code));
        window_last_accept = cycle;
        error_pending = 1'b1;
      end

      if (duty.valid) begin
        word_count++;
        last_word = int'(duty.duty);
        last_word_tag = int'(duty.tag);
        last_word_preload = duty_preload;
        word_history.push_back(int'(duty.duty));
      end
      if (scaled_duty.valid) begin
        scaled_count++;
        last_scaled = int'(scaled_duty.duty);
        last_scaled_tag = int'(scaled_duty.tag);
      end
      last_limited = input_limited;
      if (shadow_valid) shadow_word = shadow_duty;

      // step the model with the inputs of this clock
      for (int model_id = 0; model_id < 2; model_id++) begin
        for (int index = 0; index < 7; index++) begin
          qd_dpi_comp_coef(model_id, 0, index, coef_value(cfg.bank0, index));
          qd_dpi_comp_coef(model_id, 1, index, coef_value(cfg.bank1, index));
        end
      end
      for (int model_id = 0; model_id < 2; model_id++) begin
        qd_dpi_comp_follow(model_id, int'(follow));
        qd_dpi_comp_vin(model_id, int'(aux.valid), int'(aux.chan), int'(aux.code),
                        int'(aux.tainted), int'(vin_hold), int'(vin_low), int'(cfg.vin_jump),
                        int'(pin), int'(pin_duty));
      end
      result = qd_dpi_comp_clock(
        0,
        int'(sample.valid),
        int'(sample.code),
        int'(sample.tag),
        int'(vref),
        int'(preload.valid),
        int'(preload.duty),
        int'(preload.error),
        int'(hold_swap),
        int'(freeze),
        int'(cfg.bank_sel),
        int'(duty_min),
        int'(duty_max)
      );
      exp_valid <= result[0];
      exp_preload <= result[1];
      exp_bank <= result[2];
      exp_tag <= int'(result[15:8]);
      exp_duty <= int'(result[31:16]);
      exp_scaled_valid <= qd_dpi_comp_out(0, 0) != 0;
      exp_scaled_duty <= qd_dpi_comp_out(0, 1);
      exp_scaled_tag <= qd_dpi_comp_out(0, 2);
      exp_limited <= qd_dpi_comp_out(0, 3) != 0;
      exp_gain <= qd_dpi_comp_out(0, 4);
      model_vin_used = qd_dpi_comp_out(0, 5);
      model_ratio = qd_dpi_comp_out(0, 6);
      model_u_max = qd_dpi_comp_out(0, 7);

      // step the second instance with its own bank select
      shadow_result = qd_dpi_comp_clock(
        1,
        int'(sample.valid),
        int'(sample.code),
        int'(sample.tag),
        int'(vref),
        int'(preload.valid),
        int'(preload.duty),
        int'(preload.error),
        int'(hold_swap),
        int'(freeze),
        shadow_hold ? int'(shadow_bank_sel) : int'(cfg.bank_sel),
        int'(duty_min),
        int'(duty_max)
      );
      shadow_valid <= shadow_result[0];
      shadow_bank  <= shadow_result[2];
      shadow_duty  <= int'(shadow_result[31:16]);
    end
    vref_before = int'(vref);
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  int unsigned seed = 1;
  int tag_counter = 0;

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // Integrator-pole banks
  function automatic comp_bank_t bank_from_real(real b0, real b1, real b2, real b3, real a1,
                                                real a2);
    comp_bank_t values;
    int a3;

    values.b0 = coef_t'($rtoi(b0 * 1048576.0));
    values.b1 = coef_t'($rtoi(b1 * 1048576.0));
    values.b2 = coef_t'($rtoi(b2 * 1048576.0));
    values.b3 = coef_t'($rtoi(b3 * 1048576.0));
    values.a1 = coef_t'($rtoi(a1 * 1048576.0));
    values.a2 = coef_t'($rtoi(a2 * 1048576.0));
    a3 = -1048576 - int'(values.a1) - int'(values.a2);
    values.a3 = coef_t'(a3);
    return values;
  endfunction

  function automatic comp_bank_t random_bank(bit integrator);
    comp_bank_t values;

    values.b0 = coef_t'(random_range(-(1 << 23), (1 << 23) - 1));
    values.b1 = coef_t'(random_range(-(1 << 23), (1 << 23) - 1));
    values.b2 = coef_t'(random_range(-(1 << 23), (1 << 23) - 1));
    values.b3 = coef_t'(random_range(-(1 << 23), (1 << 23) - 1));
    values.a1 = coef_t'(random_range(-(1 << 21), (1 << 21) - 1));
    values.a2 = coef_t'(random_range(-(1 << 21), (1 << 21) - 1));
    if (integrator) values.a3 = coef_t'(-1048576 - int'(values.a1) - int'(values.a2));
    else values.a3 = coef_t'(random_range(-(1 << 21), (1 << 21) - 1));
    return values;
  endfunction

  task automatic idle_inputs();
    sample  <= '0;
    preload <= '0;
    aux     <= '0;
  endtask

  task automatic wait_clocks(int count);
    repeat (count) @(posedge clk_i);
  endtask

  // Drive one sample now; the caller keeps the spacing
  task automatic send_sample(int code);
    sample.valid <= 1'b1;
    sample.code <= vout_code_t'(code);
    sample.tag <= tag_t'(tag_counter);
    sample.substituted <= 1'b0;
    sample.missing <= 1'b0;
    tag_counter++;
    @(posedge clk_i);
    sample <= '0;
  endtask

  // Send a sample and wait out the rest of the spacing
  task automatic sample_and_wait(int code, int spacing);
    send_sample(code);
    wait_clocks(spacing - 1);
  endtask

  task automatic send_preload(int duty_value, int error_value);
    preload.valid <= 1'b1;
    preload.duty  <= duty_t'(duty_value);
    preload.error <= error_t'(error_value);
    @(posedge clk_i);
    preload <= '0;
  endtask

  task automatic apply_reset(int clocks);
    rst_ni  <= 1'b0;
    sample  <= '0;
    preload <= '0;
    aux     <= '0;
    wait_clocks(clocks);
    rst_ni <= 1'b1;
    @(posedge clk_i);
  endtask

  task automatic default_config();
    cfg.vref <= ref_t'(3000 * 256);
    vref <= ref_t'(3000 * 256);
    follow <= 1'b0;
    cfg.bank_sel <= 1'b0;
    cfg.bank0 <= bank_from_real(3.0, -4.5, 1.0, 0.6, -1.75, 0.875);
    cfg.bank1 <= bank_from_real(2.0, -3.0, 1.2, -0.1, -1.5, 0.56);
    duty_min <= '0;
    duty_max <= duty_t'(DutyMaxDefault);
    hold_swap <= 1'b0;
    freeze <= 1'b0;
    sample <= '0;
    preload <= '0;
    cfg.vin_jump <= 12'(VinJumpDefault);
    aux <= '0;
    vin_hold <= 1'b0;
    vin_low <= '0;
    pin <= 1'b0;
    pin_duty <= '0;
  endtask

  task automatic begin_test(string name);
    test_name = name;
    checks = 0;
    errors = 0;
    word_count = 0;
    word_history.delete();
    scaled_count = 0;
    $display("test %s", name);
    default_config();
    apply_reset(3);
  endtask

  task automatic end_test();
    wait_clocks(40);
    if (errors == 0 && checks > 0) begin
      tests_passed++;
      $display("  PASS %s: %0d checks, %0d words of u, %0d duty words", test_name, checks,
               word_count, scaled_count);
    end else begin
      tests_failed++;
      $display("  FAIL %s: %0d checks, %0d mismatches, %0d duty words", test_name, checks, errors,
               word_count);
    end
  endtask

  // Code for a wanted error in Vout LSBs with the default reference
  function automatic int code_for_error(int codes);
    return 3000 - codes;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // First sample after reset and a directed error pattern on bank 0
  task automatic test_directed();
    int pattern[$] = '{0, 1, 1, -1, 3, 0, 0, 5, -4, 2, 0, 0, 0, 10, -10, 0};
    begin_test("directed");
    foreach (pattern[index]) sample_and_wait(code_for_error(pattern[index]), 40);
    repeat (200) sample_and_wait(code_for_error(random_range(-3, 3)), 32);
    check(word_count == pattern.size() + 200, "duty word count");
    end_test();
  endtask

  // One code of mean error on a bank with sum(b) = 31 after a preload to 20000
  task automatic integrator_run(int direction);
    comp_bank_t values;
    int duty_expected;
    longint history_expected;
    longint history_seen;
    int first_change;

    values.b0 = coef_t'(10);
    values.b1 = coef_t'(7);
    values.b2 = coef_t'(8);
    values.b3 = coef_t'(6);
    values.a1 = coef_t'(-1048576);
    values.a2 = '0;
    values.a3 = '0;
    cfg.bank0 <= values;
    cfg.bank1 <= values;
    wait_clocks(2);

    // fill the window with the code of this run, so that e = 384 direction from here on
    repeat (12) sample_and_wait(code_for_error(direction), 40);
    check(next_error(code_for_error(direction)) == direction * 384, "window error of one code");
    send_preload(20000, direction * 384);
    wait_clocks(30);

    // The band leaves e = 192. With the error history at e and U(0) = 20000 * 2^16,
    // H = 21 e + 16 U, so acc(k) = 20000 * 2^20 + 5952 k direction and U grows by 372
    // (0.0057 LSB) per sample. The rounded duty first moves when 5952 k passes 2^19, at k = 89,
    // and again at k = 265.
    first_change = 0;
    for (int k = 1; k <= 300; k++) begin
      sample_and_wait(code_for_error(direction), 40);
      duty_expected = 20000 + direction * ((k >= 265) ? 2 : (k >= 89) ? 1 : 0);
      history_expected = 64'd20000 * 65536 + longint'(direction * 372 * k);
      history_seen = longint'(dut.u_run.output_history_q[0]);
      check(last_word == duty_expected, $sformatf(
            "sample %0d gave %0d expected %0d", k, last_word, duty_expected));
      check(history_seen == history_expected, $sformatf(
            "history after sample %0d is %0d expected %0d", k, history_seen, history_expected));
      if (first_change == 0 && last_word != 20000) first_change = k;
    end
    $display("  error %0d code: duty left 20000 at sample %0d, history step %0d", direction,
             first_change,
             longint'(dut.u_run.output_history_q[0]) - longint'(dut.u_run.output_history_q[1]));
  endtask

  // Mean errors of 6 and 7 twelfths of a code, from a window of 2999 and 3000 codes
  task automatic band_run(int below, int step);
    longint history_start;
    longint history_seen;
    int pattern[12];
    foreach (pattern[i]) pattern[i] = (i < below) ? 2999 : 3000;
    repeat (24) sample_and_wait(pattern[0], 40);
    for (int n = 0; n < 12; n++) sample_and_wait(pattern[n], 40);
    send_preload(20000, next_error(pattern[0]));
    wait_clocks(30);
    history_start = 64'd20000 * 65536;
    for (int k = 1; k <= 120; k++) begin
      sample_and_wait(pattern[(k-1)%12], 40);
      history_seen = longint'(dut.u_run.output_history_q[0]);
      check(history_seen == history_start + longint'(step * k), $sformatf(
            "%0d of 12 codes low, sample %0d: history %0d expected %0d",
            below,
            k,
            history_seen,
            history_start + longint'(step * k)
            ));
    end
    $display("  %0d of 12 codes below the reference: history step %0d, duty %0d", below,
             longint'(dut.u_run.output_history_q[0]) - longint'(dut.u_run.output_history_q[1]),
             last_word);
  endtask

  task automatic test_integrator();
    begin_test("integrator");
    integrator_run(1);
    integrator_run(-1);

    // Half a code of mean error (window error 192) stops the integrator, 7/12 of a code
    // (224, 32 after the band) moves U by 31 * 32 / 16 = 62 per sample
    band_run(6, 0);
    band_run(7, 62);
    end_test();
  endtask

  // Random codes, spacing and limits on random banks
  task automatic test_random();
    begin_test("random");
    cfg.bank0 <= random_bank(1'b1);
    cfg.bank1 <= random_bank(1'b0);
    for (int n = 0; n < 3000; n++) begin
      if (n % 500 == 250) cfg.bank_sel <= ~cfg.bank_sel;
      if (n % 97 == 0) begin
        duty_min <= duty_t'(random_range(0, 20000));
        duty_max <= duty_t'(random_range(10000, 65535));
      end
      if (n % 211 == 0) vref <= ref_t'(random_range(0, (1 << 20) - 1));
      if (n % 53 == 0) follow <= random_range(0, 2) != 0;
      if (n % 7 == 0) vref <= ref_t'(int'(vref) + random_range(-800, 800));
      sample_and_wait(random_range(0, 4095), random_range(Spacing, 80));
    end
    follow <= 1'b0;
    end_test();
  endtask

  // Reference feed-forward. A move of 100/256 code keeps the error in the dead band, so only
  // the feed-forward moves u: floor(768100 * 22370 / 16) - floor(768000 * 22370 / 16) is
  // 139812, 2.13 duty LSB.
  task automatic test_follow();
    int first_word;
    begin_test("follow");
    repeat (2) sample_and_wait(3000, 60);
    send_preload(20000, 0);
    wait_clocks(40);
    repeat (3) sample_and_wait(3000, 60);
    check(last_word == 20000, $sformatf("flat start at %0d expected 20000", last_word));

    // no move without follow
    vref <= ref_t'(768100);
    repeat (3) sample_and_wait(3000, 60);
    check(last_word == 20000, $sformatf("moved to %0d without follow", last_word));

    // A sample takes the reference of the clock before it, its commit moves the history, and
    // the sample after it gives the moved u
    follow <= 1'b1;
    repeat (3) sample_and_wait(3000, 60);
    vref <= ref_t'(768000);
    repeat (2) sample_and_wait(3000, 60);
    first_word = last_word;
    sample_and_wait(3000, 60);
    check(first_word == 20000 && last_word == 19998, $sformatf(
          "move of -100 gave %0d then %0d, expected 20000 then 19998", first_word, last_word));
    vref <= ref_t'(768100);
    repeat (3) sample_and_wait(3000, 60);
    check(last_word == 20000, $sformatf("move back gave %0d expected 20000", last_word));

    // a frozen commit takes the reference but moves nothing
    freeze <= 1'b1;
    vref   <= ref_t'(768000);
    repeat (3) sample_and_wait(3000, 60);
    freeze <= 1'b0;
    repeat (3) sample_and_wait(3000, 60);
    check(last_word == 20000, $sformatf("move under freeze gave %0d expected 20000", last_word));

    // the moved history is clamped to u_max, which is duty_max + 1 at the nominal input
    duty_max <= duty_t'(20000);
    vref <= ref_t'(768100);
    repeat (4) sample_and_wait(3000, 60);
    check(last_word == 20001, $sformatf("clamped move gave %0d expected 20001", last_word));
    duty_max <= duty_t'(DutyMaxDefault);
    vref <= ref_t'(768000);
    repeat (3) sample_and_wait(3000, 60);
    check(last_word == 19999, $sformatf("move from the clamp gave %0d expected 19999", last_word));
    follow <= 1'b0;
    vref   <= ref_t'(3000 * 256);
    end_test();
  endtask

  // Swaps, a swap held by hold_swap_i, and the bump at zero error
  task automatic test_swap();
    int word_after;
    int word_old_bank;
    begin_test("swap");

    // settle at zero error
    repeat (40) sample_and_wait(code_for_error(0), 60);
    repeat (20) sample_and_wait(code_for_error(2), 60);

    // zero error over two windows, so that the error is constant and bank 0 has settled at
    // the swap
    repeat (24) sample_and_wait(code_for_error(0), 60);

    // swap at the commit of the next sample while the second model instance stays on bank 0
    shadow_bank_sel <= bank;
    shadow_hold <= 1'b1;
    cfg.bank_sel <= 1'b1;
    sample_and_wait(code_for_error(0), 60);

    // the first word of bank 1 must match what bank 0 gives at the same sample and error
    sample_and_wait(code_for_error(0), 60);
    word_after = last_word;
    word_old_bank = shadow_word;
    check(bank == 1'b1, "bank 1 after the swap");
    check(shadow_bank == 1'b0, "second model instance left bank 0");
    check(word_after - word_old_bank <= 2 && word_old_bank - word_after <= 2, $sformatf(
          "swap bump: bank 1 gave %0d, bank 0 would give %0d", word_after, word_old_bank));
    $display("  swap word %0d, bank 0 alone %0d", word_after, word_old_bank);
    shadow_hold <= 1'b0;

    // a swap requested while hold_swap_i is high waits for the release
    hold_swap   <= 1'b1;
    wait_clocks(5);
    cfg.bank_sel <= 1'b0;
    repeat (6) sample_and_wait(code_for_error(random_range(-2, 2)), 60);
    check(bank == 1'b1, "held swap not applied");
    hold_swap <= 1'b0;
    repeat (3) sample_and_wait(code_for_error(random_range(-2, 2)), 60);
    check(bank == 1'b0, "held swap applied after release");

    // swap requested and withdrawn while held: no swap
    hold_swap <= 1'b1;
    cfg.bank_sel <= 1'b1;
    repeat (2) sample_and_wait(code_for_error(1), 60);
    cfg.bank_sel <= 1'b0;
    hold_swap <= 1'b0;
    repeat (2) sample_and_wait(code_for_error(1), 60);
    check(bank == 1'b0, "withdrawn swap not applied");

    // swap at the commit clock of a sample and one clock after it
    for (int offset = 4; offset <= 9; offset++) begin
      send_sample(code_for_error(random_range(-3, 3)));
      wait_clocks(offset - 1);
      cfg.bank_sel <= ~cfg.bank_sel;
      wait_clocks(60 - offset);
    end
    repeat (20) sample_and_wait(code_for_error(random_range(-3, 3)), 33);
    end_test();
  endtask

  // Preloads at every phase of the sample timing
  task automatic test_preload();
    begin_test("preload");
    repeat (10) sample_and_wait(code_for_error(1), 60);

    // preload between samples: the next word equals D at error e_h and is flagged
    for (int n = 0; n < 40; n++) begin
      int preload_duty = random_range(1000, 40000);
      int error_codes = random_range(-6, 6);
      send_preload(preload_duty, next_error(code_for_error(error_codes)));
      wait_clocks(random_range(20, 40));
      sample_and_wait(code_for_error(error_codes), 40);
      wait_clocks(8);
      check(last_word == preload_duty, $sformatf(
            "first word after preload %0d expected %0d", last_word, preload_duty));
      check(last_word_preload, "first word after preload not flagged");
      sample_and_wait(code_for_error(random_range(-3, 3)), 40);
    end

    // preload at every clock relative to a sample, 0 to 40 clocks after it
    for (int offset = -3; offset <= 40; offset++) begin
      int preload_duty = random_range(1000, 40000);
      int error_codes = random_range(-6, 6);
      send_sample(code_for_error(random_range(-3, 3)));
      if (offset >= 1) begin
        wait_clocks(offset - 1);
        send_preload(preload_duty, error_codes * 256);
        wait_clocks(60 - offset - 1);
      end else begin
        wait_clocks(60 + offset - 1);
        send_preload(preload_duty, error_codes * 256);
        wait_clocks(-offset - 1);
      end
      repeat (2) sample_and_wait(code_for_error(error_codes), 60);
    end

    // back-to-back preloads abandon each other, and a sample abandons a preload run
    for (int gap = 1; gap <= 24; gap++) begin
      send_preload(random_range(1000, 40000), random_range(-2000, 2000));
      wait_clocks(gap - 1);
      send_preload(random_range(1000, 40000), random_range(-2000, 2000));
      wait_clocks(random_range(0, 25));
      repeat (2) sample_and_wait(code_for_error(random_range(-3, 3)), 40);
    end

    // preload together with a swap at one commit uses the new bank
    send_sample(code_for_error(0));
    wait_clocks(5);
    cfg.bank_sel <= ~cfg.bank_sel;
    send_preload(30000, next_error(code_for_error(0)));
    wait_clocks(50);
    sample_and_wait(code_for_error(0), 60);
    check(last_word == 30000, "preload with swap");
    check(last_word_preload, "preload with swap not flagged");
    end_test();
  endtask

  // Clamps and anti-windup
  task automatic test_clamp();
    int recovered;
    int reversal;
    begin_test("clamp");
    duty_max <= duty_t'(30000);
    duty_min <= duty_t'(2000);

    // drive into the upper clamp for a long time
    repeat (400) sample_and_wait(code_for_error(500), 40);
    check(last_word == u_max_of(30000, 65536), "upper clamp reached");
    check(last_scaled == 30000, "duty word at the upper clamp");

    // reverse the error: without windup the output leaves the clamp within a few samples of
    // the window error changing sign
    recovered = 0;
    reversal  = 0;
    for (int n = 0; n < 12; n++) begin
      if (reversal == 0 && next_error(code_for_error(-500)) < 0) reversal = n + 1;
      sample_and_wait(code_for_error(-500), 40);
      if (last_word < u_max_of(30000, 65536) && recovered == 0) recovered = n + 1;
    end
    check(reversal != 0 && recovered != 0 && recovered <= reversal + 2, $sformatf(
          "left the upper clamp after %0d, error reversed at %0d", recovered, reversal));

    // lower clamp and recovery
    repeat (400) sample_and_wait(code_for_error(-500), 40);
    check(last_word == 2000, "lower clamp reached");
    recovered = 0;
    reversal  = 0;
    for (int n = 0; n < 12; n++) begin
      if (reversal == 0 && next_error(code_for_error(500)) > 0) reversal = n + 1;
      sample_and_wait(code_for_error(500), 40);
      if (last_word > 2000 && recovered == 0) recovered = n + 1;
    end
    check(reversal != 0 && recovered != 0 && recovered <= reversal + 2, $sformatf(
          "left the lower clamp after %0d, error reversed at %0d", recovered, reversal));

    // Limits that cross, and limits changed around the clock that feeds the limits of u. The
    // limits of u read in clock c + 5 come from the duty limits of clock c + 2 through the gain,
    // and the duty word is clamped with those of clock c + 9.
    duty_min <= duty_t'(40000);
    duty_max <= duty_t'(30000);
    repeat (20) sample_and_wait(code_for_error(random_range(-40, 40)), 40);
    for (int offset = 2; offset <= 8; offset++) begin
      duty_min <= duty_t'(10000 + offset);
      duty_max <= duty_t'(10000 + offset);
      wait_clocks(5);
      send_sample(code_for_error(random_range(-40, 40)));
      wait_clocks(offset - 1);
      duty_min <= duty_t'(50000 + offset);
      duty_max <= duty_t'(50000 + offset);
      wait_clocks(40 - offset);
      check(last_word >= ((offset <= 2) ? 50000 : 10000) + offset && last_word <= u_max_of(
            ((offset <= 2) ? 50000 : 10000) + offset, 65536), $sformatf(
            "limits changed at c + %0d gave u %0d", offset, last_word));
      check(last_scaled == 50000 + offset, $sformatf(
            "limits changed at c + %0d gave the duty word %0d", offset, last_scaled));
    end
    end_test();
  endtask

  // Freeze holds the state and still produces words
  task automatic test_freeze();
    int frozen_word;
    begin_test("freeze");
    repeat (20) sample_and_wait(code_for_error(random_range(-3, 3)), 40);

    // fill the window so that every frozen sample has the same error
    repeat (12) sample_and_wait(code_for_error(2), 40);
    freeze <= 1'b1;
    sample_and_wait(code_for_error(2), 40);
    frozen_word = last_word;
    repeat (10) begin
      sample_and_wait(code_for_error(2), 40);
      check(last_word == frozen_word, "frozen state advanced");
    end

    // no swap while frozen, then a preload applied while frozen
    cfg.bank_sel <= ~cfg.bank_sel;
    repeat (3) sample_and_wait(code_for_error(2), 40);
    check(bank == 1'b0, "swap applied while frozen");
    send_preload(25000, next_error(code_for_error(2)));
    wait_clocks(30);
    sample_and_wait(code_for_error(2), 40);
    check(last_word == 25000, "preload while frozen");
    freeze <= 1'b0;
    repeat (5) sample_and_wait(code_for_error(random_range(-3, 3)), 40);
    check(bank == 1'b1, "swap after freeze");

    // freeze toggled at every clock around the commit
    for (int offset = 4; offset <= 10; offset++) begin
      send_sample(code_for_error(random_range(-3, 3)));
      wait_clocks(offset - 1);
      freeze <= 1'b1;
      @(posedge clk_i);
      freeze <= 1'b0;
      wait_clocks(40 - offset - 1);
    end
    end_test();
  endtask

  // Reset asserted at every clock of a sample's flight and of the runs
  task automatic test_reset();
    begin_test("reset");
    for (int offset = 0; offset <= 40; offset++) begin
      repeat (3) sample_and_wait(code_for_error(random_range(-5, 5)), 40);
      if (offset % 3 == 0) send_preload(random_range(1000, 40000), random_range(-1000, 1000));
      send_sample(code_for_error(random_range(-5, 5)));
      wait_clocks(offset);

      // a sample in the first clock after reset, or one clock later
      rst_ni  <= 1'b0;
      sample  <= '0;
      preload <= '0;
      wait_clocks(random_range(1, 4));
      rst_ni <= 1'b1;
      if (offset % 2 == 1) begin
        sample_and_wait(code_for_error(random_range(-5, 5)), 40);
      end else begin
        @(posedge clk_i);
        sample_and_wait(code_for_error(random_range(-5, 5)), 40);
      end
    end
    end_test();
  endtask

  // Bank with y = 4 e: b0 = -b1 = 4.0 and a1 = -1 leave H = 0 after every shift
  function automatic comp_bank_t proportional_bank();
    comp_bank_t values;
    values    = '0;
    values.b0 = coef_t'(4 << 20);
    values.b1 = coef_t'(-(4 << 20));
    values.a1 = coef_t'(-1048576);
    return values;
  endfunction

  // First sample after reset fills the window, reference timing, window shift while frozen
  task automatic test_window();
    begin_test("window");
    cfg.bank0 <= proportional_bank();
    cfg.bank1 <= proportional_bank();
    vref <= ref_t'(768101);
    wait_clocks(2);

    // a sample in the first clock after reset sees W = 12 * 2990, a window error of 31932 / 8 = 3991.5
    // and e = 3799 after the band
    rst_ni <= 1'b0;
    wait_clocks(2);
    rst_ni <= 1'b1;
    send_sample(2990);
    wait_clocks(39);
    check(last_word == 15196, $sformatf("first sample gave %0d expected 15196", last_word));

    // one copy leaves per sample: window errors 4375, then 8215 at the twelfth and 8599 at the
    // thirteenth, each 192 less after the band
    sample_and_wait(2978, 40);
    check(last_word == 16732, $sformatf("second sample gave %0d expected 16732", last_word));
    repeat (10) sample_and_wait(2978, 40);
    check(last_word == 32092, $sformatf("twelfth sample gave %0d expected 32092", last_word));
    sample_and_wait(2978, 40);
    check(last_word == 33628, $sformatf("thirteenth sample gave %0d expected 33628", last_word));

    // vref is sampled in clock c - 1, and 768000 gives a window error of 8448, e = 8256
    vref <= ref_t'(768000);
    sample_and_wait(2978, 40);
    check(last_word == 33628, $sformatf("vref of clock c used, gave %0d", last_word));
    sample_and_wait(2978, 40);
    check(last_word == 33024, $sformatf("settled vref gave %0d expected 33024", last_word));
    vref <= ref_t'(768101);
    @(posedge clk_i);
    vref <= ref_t'(768000);
    sample_and_wait(2978, 40);
    check(last_word == 33628, $sformatf("vref of clock c - 1 not used, gave %0d", last_word));

    // the window shifts while frozen: k codes of 2990 give e = 8256 - 384 k
    freeze <= 1'b1;
    for (int k = 1; k <= 6; k++) begin
      sample_and_wait(2990, 40);
      check(last_word == 33024 - 1536 * k, $sformatf(
            "frozen sample %0d gave %0d expected %0d", k, last_word, 33024 - 1536 * k));
    end
    freeze <= 1'b0;
    sample_and_wait(2990, 40);
    check(last_word == 22272, $sformatf("sample after the freeze gave %0d", last_word));
    end_test();
  endtask

  // A ripple that repeats every 12 samples gives one duty once the window is full
  task automatic test_ripple();
    int ripple[12] = '{-8, -6, -3, 0, 3, 6, 8, 6, 3, 0, -3, -6};
    int fill_low = 65535;
    int fill_high = 0;
    begin_test("ripple");

    // 10 codes below the reference: 12 * 256 * 10 / 8 = 3840, e = 3648 and y = 4 e = 14592
    cfg.bank0 <= proportional_bank();
    cfg.bank1 <= proportional_bank();
    wait_clocks(2);
    for (int n = 0; n < 60; n++) begin
      sample_and_wait(2990 + ripple[n%12], 100);
      if (n < 11) begin
        fill_low  = (last_word < fill_low) ? last_word : fill_low;
        fill_high = (last_word > fill_high) ? last_word : fill_high;
      end else begin
        check(last_word == 14592, $sformatf(
              "ripple sample %0d gave %0d expected 14592", n + 1, last_word));
      end
    end
    $display("  words %0d to %0d while the window fills, then 14592", fill_low, fill_high);

    // around the reference on bank 0: e = 0, so after a preload to 21000 at e_h = 0 the state
    // stays flat and every word is 21000
    cfg.bank0 <= bank_from_real(3.0, -4.5, 1.0, 0.6, -1.75, 0.875);
    cfg.bank1 <= bank_from_real(3.0, -4.5, 1.0, 0.6, -1.75, 0.875);
    for (int n = 0; n < 24; n++) sample_and_wait(3000 + ripple[n%12], 100);
    send_preload(21000, 0);
    wait_clocks(30);
    for (int n = 0; n < 48; n++) begin
      sample_and_wait(3000 + ripple[n%12], 100);
      check(last_word == 21000, $sformatf(
            "ripple sample %0d on bank 0 gave %0d expected 21000", n + 1, last_word));
    end
    end_test();
  endtask

  // Everything at random
  task automatic test_mixed();
    begin_test("mixed");
    cfg.bank0 <= random_bank(1'b1);
    cfg.bank1 <= random_bank(1'b1);
    for (int n = 0; n < 4000; n++) begin
      int action = random_range(0, 99);
      if (action < 4) cfg.bank_sel <= ~cfg.bank_sel;
      else if (action < 8) hold_swap <= ~hold_swap;
      else if (action < 11) freeze <= ~freeze;
      else if (action < 13) begin
        if (cfg.bank_sel) cfg.bank0 <= random_bank(1'b1);
        else cfg.bank1 <= random_bank(1'b1);
      end else if (action < 14) apply_reset(random_range(1, 3));
      if (random_range(0, 9) == 0) begin
        wait_clocks(random_range(0, 30));
        send_preload(random_range(0, 65535), random_range(-(1 << 17), (1 << 17) - 1));
      end
      sample_and_wait(code_for_error(random_range(-12, 12)), random_range(Spacing, 70));
    end
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Input feed-forward
  // ---------------------------------------------------------------------------

  // Drive one auxiliary sample now
  task automatic send_aux(int code, aux_chan_e chan = AuxVin, bit tainted = 1'b0);
    aux.valid <= 1'b1;
    aux.chan <= chan;
    aux.code <= aux_code_t'(code);
    aux.tainted <= tainted;
    @(posedge clk_i);
    aux <= '0;
  endtask

  // Vin samples of one code, enough for the escape from any tap value, then the pipelines
  task automatic vin_settle(int code);
    repeat (4) begin
      send_aux(code);
      wait_clocks(20);
    end
    wait_clocks(12);
  endtask

  // Gain of the specification formula, computed here apart from the model
  function automatic int gain_of(int vin_used);
    return int'((longint'(vin_used) * 64'd1431656) >> 16);
  endfunction

  // Upper limit of u for a duty limit and a gain
  function automatic int u_max_of(int duty_limit, int gain);
    longint limit;
    limit = (longint'(duty_limit) * longint'(gain) + 64'd131071) >> 16;
    return (limit > 65535) ? 65535 : int'(limit);
  endfunction

  // Vin code in use once every tap holds this code
  function automatic int vin_in_use(int code, int low);
    int lower;
    lower = (low > 1016) ? low : 1016;
    if (code < lower) code = lower;
    return (code > 3750) ? 3750 : code;
  endfunction

  // Duty word of u at a Vin code in use, in reals, before the duty clamp
  function automatic int ideal_word(int value, int vin_used);
    return int'($floor(real'(value) * real'(VinNominal) / real'(vin_used) + 0.5));
  endfunction

  // A duty word within one LSB and the stated table error of its ideal value
  function automatic bit near_ideal(int word, int ideal);
    int allowed;
    allowed = 1 + int'($ceil(real'(ideal) * 6.3e-5));
    return word - ideal <= allowed && ideal - word <= allowed;
  endfunction

  // Duty words of the same u follow 3000 / Vu
  task automatic check_ratio(int vin_used, string what);
    int ideal;
    ideal = ideal_word(last_word, vin_used);
    if (ideal > int'(duty_max)) ideal = int'(duty_max);
    check(near_ideal(last_scaled, ideal), $sformatf(
          "%s: u %0d at Vin code %0d gave %0d, 3000 / Vu gives %0d",
          what,
          last_word,
          vin_used,
          last_scaled,
          ideal
          ));
    check(int'(vin_gain) == gain_of(vin_used), $sformatf(
          "%s: vin_gain %0d, Vu %0d gives %0d", what, vin_gain, vin_used, gain_of(vin_used)));
  endtask

  // Settle u at a value with a flat state at zero error
  task automatic hold_u(int value);
    repeat (12) sample_and_wait(code_for_error(0), 40);
    send_preload(value, 0);
    wait_clocks(30);
    repeat (2) sample_and_wait(code_for_error(0), 40);
  endtask

  // Table, ratio and gain against the figures of the specification and 3000 / Vu in reals
  task automatic test_feed_arithmetic();
    real worst_range;
    real worst_table;
    begin_test("feed_arithmetic");
    check(qd_dpi_comp_feed_math(0, 0, 0) == 193512, "T(0)");
    check(qd_dpi_comp_feed_math(0, 124, 0) == 65536, "T(124)");
    check(qd_dpi_comp_feed_math(0, 171, 0) == 52401, "T(171)");
    check(qd_dpi_comp_feed_math(1, 3000, 0) == 65536, "K at code 3000");
    check(qd_dpi_comp_feed_math(2, 3000, 0) == 65536, "G at code 3000");
    check(qd_dpi_comp_feed_math(2, 3750, 0) == 81920, "G at code 3750");
    check(qd_dpi_comp_feed_math(3, 3000, 0) == 3000, "Vu of code 3000");
    check(qd_dpi_comp_feed_math(3, 800, 0) == 1016, "Vu floor of the table");
    check(qd_dpi_comp_feed_math(3, 800, 1500) == 1500, "Vu at the undervoltage threshold");
    check(qd_dpi_comp_feed_math(3, 4000, 0) == 3750, "Vu at the top of the range");
    check(qd_dpi_comp_feed_math(3, 2000, 4000) == 3750, "Vu with an empty range");
    check(qd_dpi_comp_feed_math(6, 10, 20) == 10, "trend of two rises");
    check(qd_dpi_comp_feed_math(6, 20, 10) == 10, "trend of two rises, smaller first");
    check(qd_dpi_comp_feed_math(6, -10, -20) == -10, "trend of two falls");
    check(qd_dpi_comp_feed_math(6, 10, -5) == 0, "trend of opposite steps");
    check(qd_dpi_comp_feed_math(6, -3, 0) == 0, "trend after a flat step");
    check(qd_dpi_comp_feed_math(4, 45875, 81920) == 57343, "u_min formula at 60 V");
    check(qd_dpi_comp_feed_math(7, 45875, 81920) == 57345, "u_max at 60 V");
    check(qd_dpi_comp_feed_math(7, 45875, 65536) == 45876, "u_max at code 3000");
    check(qd_dpi_comp_feed_math(7, 65535, 81920) == 65535, "u_max saturates");

    // Check that u at its upper limit scales to the duty clamp over the whole table
    for (int code = 1016; code <= 3750; code++) begin
      longint u_max;
      longint word;
      u_max = qd_dpi_comp_feed_math(7, 45875, qd_dpi_comp_feed_math(2, longint'(code), 0));
      word  = qd_dpi_comp_feed_math(5, u_max, qd_dpi_comp_feed_math(1, longint'(code), 0));
      check(word >= 45875, $sformatf(
            "duty word %0d at u_max below the clamp at code %0d", word, code));
    end
    check(qd_dpi_comp_feed_math(5, 20000, 65536) == 20000, "duty word at unity");
    check(qd_dpi_comp_feed_math(5, 1, 32768) == 1, "duty word rounds a half up");
    worst_range = 0.0;
    worst_table = 0.0;
    for (int code = 1016; code <= 3750; code++) begin
      real error;
      error = real'(qd_dpi_comp_feed_math(1, longint'(code), 0)) /
          (3000.0 * 65536.0 / real'(code)) - 1.0;
      if (error < 0.0) error = -error;
      if (error > worst_table) worst_table = error;
      if (code >= 2250 && error > worst_range) worst_range = error;
      check(gain_of(code) == int'(qd_dpi_comp_feed_math(2, longint'(code), 0)), $sformatf(
            "G of code %0d", code));
    end
    $display("  largest relative error of K: %.2e from 36 V to 60 V, %.2e over the table",
             worst_range, worst_table);
    check(worst_range < 2.1e-5, "K error from 36 V to 60 V");
    check(worst_table < 6.3e-5, "K error over the table");
    wait_clocks(2);
    check(int'(vin_gain) == 65536, "vin_gain_o after reset");
    end_test();
  endtask

  // Vin steps and a slow ramp from 36 V to 60 V and back, outside the range and under the
  // undervoltage threshold, at a fixed u
  task automatic test_vin_sweep();
    int levels[$] = '{2250, 2500, 2750, 3000, 3250, 3500, 3750, 3600, 3100, 2600, 2250};
    begin_test("vin_sweep");
    hold_u(20000);
    foreach (levels[i]) begin
      vin_settle(levels[i]);
      repeat (2) sample_and_wait(code_for_error(0), 40);
      check_ratio(levels[i], $sformatf("step to %0d", levels[i]));
    end
    $display("  u %0d gave duty words %0d at 36 V and %0d at 60 V", last_word, ideal_word(
             last_word, 2250), ideal_word(last_word, 3750));

    // ramp of 15 codes per Vin sample, each followed by a Vout sample
    for (int code = 2250; code <= 3750; code += 15) begin
      send_aux(code);
      sample_and_wait(code_for_error(0), 45);
    end
    for (int code = 3750; code >= 2250; code -= 15) begin
      send_aux(code);
      sample_and_wait(code_for_error(0), 45);
    end

    // above the range, and under the floor of the table and the threshold
    vin_settle(4000);
    sample_and_wait(code_for_error(0), 40);
    check_ratio(3750, "above 60 V");
    vin_settle(900);
    sample_and_wait(code_for_error(0), 40);
    check_ratio(1016, "below the table");
    vin_low <= aux_code_t'(1500);
    wait_clocks(12);
    sample_and_wait(code_for_error(0), 40);
    check_ratio(1500, "below the undervoltage threshold");
    vin_low <= aux_code_t'(4000);
    wait_clocks(12);
    sample_and_wait(code_for_error(0), 40);
    check_ratio(3750, "threshold above the range");
    vin_low <= '0;
    vin_settle(3000);
    sample_and_wait(code_for_error(0), 40);
    check_ratio(3000, "back at 48 V");
    check(last_scaled == last_word, "duty word equals u at code 3000");
    end_test();
  endtask

  // Rail codes, tainted samples and temperature samples never enter the filter
  task automatic test_vin_rails();
    begin_test("vin_rails");
    hold_u(18000);
    vin_settle(2800);
    sample_and_wait(code_for_error(0), 40);
    check_ratio(2800, "settled");
    for (int n = 0; n < 12; n++) begin
      send_aux((n % 2 == 1) ? 4095 : 0);
      sample_and_wait(code_for_error(0), 40);
    end
    check_ratio(2800, "after rail codes");
    repeat (6) begin
      send_aux(2000, AuxVin, 1'b1);
      send_aux(2000, AuxTemp);
      sample_and_wait(code_for_error(0), 40);
    end
    check_ratio(2800, "after tainted and temperature samples");
    repeat (4) send_aux(4095);
    send_aux(2790);
    wait_clocks(12);
    sample_and_wait(code_for_error(0), 40);
    check(int'(vin_gain) != gain_of(2800), "clean sample after rail codes not taken");
    end_test();
  endtask

  // Jumps past J are held off until the third in a row
  task automatic test_vin_jumps();
    int gain_before;
    begin_test("vin_jumps");
    hold_u(20000);
    vin_settle(3000);
    gain_before = int'(vin_gain);
    repeat (2) begin
      send_aux(3257);
      wait_clocks(12);
      check(int'(vin_gain) == gain_before, "jump of 257 taken before the escape");
    end
    send_aux(3000);
    repeat (2) begin
      send_aux(3257);
      wait_clocks(12);
      check(int'(vin_gain) == gain_before, "jump count not cleared by a plausible sample");
    end
    send_aux(3257);
    wait_clocks(12);
    check(int'(vin_gain) == gain_of(3257), $sformatf(
          "third jump: vin_gain %0d expected %0d", vin_gain, gain_of(3257)));
    send_aux(3257 + 256);
    wait_clocks(12);
    check(int'(vin_gain) == gain_of(3257 + 256), "jump of exactly J shifts in");

    // smaller and zero J
    cfg.vin_jump <= 12'd16;
    vin_settle(3100);
    send_aux(3108);
    wait_clocks(20);
    send_aux(3116);
    wait_clocks(12);
    check(int'(vin_gain) == gain_of(3116 + 4), "J of 16 on a steady rise");
    send_aux(3133);
    wait_clocks(12);
    check(int'(vin_gain) == gain_of(3116 + 4), "jump of 17 held with J of 16");
    cfg.vin_jump <= 12'd0;
    send_aux(3116);
    wait_clocks(12);
    check(int'(vin_gain) == gain_of(3116), "J of 0 takes an equal code");
    repeat (3) begin
      send_aux(2900);
      sample_and_wait(code_for_error(0), 40);
    end
    check(int'(vin_gain) == gain_of(2900), "J of 0 escapes on the third");
    cfg.vin_jump <= 12'(VinJumpDefault);
    end_test();
  endtask

  // Send Vin codes in turn and check the code in use
  task automatic vin_trend_case(int codes[$], int expected, string what);
    foreach (codes[i]) begin
      send_aux(codes[i]);
      wait_clocks(20);
    end
    check(int'(vin_gain) == gain_of(expected), $sformatf(
          "%s: vin_gain %0d, Vu %0d gives %0d", what, vin_gain, expected, gain_of(expected)));
  endtask

  // The newest code is carried forward by half the smaller of its last two steps, halved
  // toward zero, and only when both steps point the same way
  task automatic test_vin_trend();
    begin_test("vin_trend");
    hold_u(20000);
    vin_settle(3000);
    vin_trend_case('{2990, 2980}, 2975, "fall of 10 per sample");
    vin_settle(3000);
    vin_trend_case('{2991, 2982}, 2978, "fall of 9 per sample");
    vin_settle(3000);
    vin_trend_case('{3009, 3018}, 3022, "rise of 9 per sample");
    vin_settle(3000);
    vin_trend_case('{3020, 3030}, 3035, "rises of 20 and 10");
    vin_settle(3000);
    vin_trend_case('{3010, 3000}, 3000, "alternating code");
    vin_settle(3000);
    vin_trend_case('{3100}, 3100, "single step");
    vin_trend_case('{3200}, 3250, "second step of 100");
    vin_trend_case('{3200}, 3200, "flat after the steps");
    vin_settle(1100);
    vin_trend_case('{1050, 1000}, 1016, "fall under the floor of the table");
    vin_settle(3700);
    vin_trend_case('{3730, 3760}, 3750, "rise over the top of the range");
    vin_settle(3000);
    end_test();
  endtask

  // The filter holds while the auxiliary ADC is faulted
  task automatic test_vin_hold();
    begin_test("vin_hold");
    hold_u(20000);
    vin_settle(3000);
    vin_hold <= 1'b1;
    for (int n = 0; n < 8; n++) begin
      send_aux(2400 + n);
      sample_and_wait(code_for_error(0), 40);
    end
    check_ratio(3000, "held");
    vin_hold <= 1'b0;
    vin_settle(2400);
    sample_and_wait(code_for_error(0), 40);
    check_ratio(2400, "released");

    // hold raised in the clock of a sample
    for (int offset = 0; offset <= 2; offset++) begin
      fork
        send_aux(2400 + 10 * (offset + 1));
        begin
          if (offset > 0) wait_clocks(offset);
          vin_hold <= 1'b1;
        end
      join
      wait_clocks(3);
      vin_hold <= 1'b0;
      sample_and_wait(code_for_error(0), 40);
    end
    end_test();
  endtask

  // Pure integrator, 0.05 duty LSB per error LSB and sample
  function automatic comp_bank_t integrator_bank();
    comp_bank_t values;
    values    = '0;
    values.b0 = coef_t'(52429);
    values.a1 = coef_t'(-1048576);
    return values;
  endfunction

  // u at its upper limit raises the flag, the duty word stays clamped, and u leaves the limit
  // without windup
  task automatic test_input_limited();
    int u_limit;
    int recovered;
    int reversal;
    begin_test("input_limited");
    cfg.bank0 <= integrator_bank();
    cfg.bank1 <= integrator_bank();
    hold_u(20000);
    vin_settle(2250);
    u_limit = u_max_of(int'(DutyMaxDefault), gain_of(2250));
    repeat (30) sample_and_wait(code_for_error(300), 40);
    check(last_word == u_limit, $sformatf("u %0d at its limit %0d", last_word, u_limit));
    check(last_limited, "input_limited_o low with u at its limit");
    check(last_scaled <= int'(DutyMaxDefault) && last_scaled >= int'(DutyMaxDefault) - 1, $sformatf(
          "duty word %0d at the clamp", last_scaled));
    $display("  36 V: u held at %0d, duty word %0d", last_word, last_scaled);

    // Vin rises: the limit of u moves with it and u follows
    vin_settle(3000);
    repeat (40) sample_and_wait(code_for_error(300), 40);
    check(last_word == u_max_of(int'(DutyMaxDefault), 65536) && last_limited, "limit of u at 48 V");

    // Vin falls again: u is clamped to the lower limit at once
    vin_settle(2400);
    sample_and_wait(code_for_error(300), 40);
    check(last_word == u_max_of(int'(DutyMaxDefault), gain_of(2400)), "u at the limit of 2400");

    // the error reverses: u leaves the limit within two samples of the sign change
    recovered = 0;
    reversal  = 0;
    for (int n = 0; n < 14; n++) begin
      if (reversal == 0 && next_error(code_for_error(-300)) < 0) reversal = n + 1;
      sample_and_wait(code_for_error(-300), 40);
      if (!last_limited && recovered == 0) recovered = n + 1;
    end
    check(reversal != 0 && recovered != 0 && recovered <= reversal + 2, $sformatf(
          "left the limit after %0d, error reversed at %0d", recovered, reversal));
    $display("  error reversed at sample %0d, u left its limit at sample %0d, u %0d after %0d",
             reversal, recovered, last_word, 14);
    check(!last_limited, "input_limited_o still high");
    end_test();
  endtask

  // Three-pole bank with the integrator pole, the regulate bank of the top-level testbench
  function automatic comp_bank_t regulate_bank();
    comp_bank_t values;
    values.b0 = coef_t'(490237);
    values.b1 = coef_t'(-485755);
    values.b2 = coef_t'(-490227);
    values.b3 = coef_t'(485765);
    values.a1 = coef_t'(-1481644);
    values.a2 = coef_t'(422526);
    values.a3 = coef_t'(10542);
    return values;
  endfunction

  // A fall of Vin lowers the limit of u in one step: with a three-pole bank and a steady
  // positive error, u stays at the new limit instead of being pulled below it by the older
  // output history
  task automatic test_limit_step();
    int high_limit;
    int low_limit;
    int lowest;
    begin_test("limit_step");
    cfg.bank0 <= regulate_bank();
    cfg.bank1 <= regulate_bank();
    hold_u(17000);
    vin_settle(1150);
    high_limit = u_max_of(int'(DutyMaxDefault), gain_of(1150));

    // Fill the window at 20 codes below the reference, then preload above the limit at that error
    repeat (12) sample_and_wait(code_for_error(20), 40);
    send_preload(high_limit + 400, 20 * 384);
    wait_clocks(30);
    repeat (8) begin
      sample_and_wait(code_for_error(20), 40);
      check(last_word == high_limit && last_limited, $sformatf(
            "u %0d at its limit %0d before the step", last_word, high_limit));
    end

    // Step the Vin code in use down to the floor of the table
    vin_settle(1016);
    low_limit = u_max_of(int'(DutyMaxDefault), gain_of(1016));
    lowest = 65535;
    for (int n = 0; n < 12; n++) begin
      sample_and_wait(code_for_error(20), 40);
      if (last_word < lowest) lowest = last_word;
      check(last_word == low_limit && last_limited, $sformatf(
            "sample %0d after the step: u %0d, limit %0d", n + 1, last_word, low_limit));
    end
    $display("  limit of u %0d to %0d, lowest u after the step %0d", high_limit, low_limit, lowest);
    end_test();
  endtask

  // Error that the next sample with this code passes to the filter
  function automatic int next_filter_error(int code);
    return filter_error(code, int'(vref));
  endfunction

  // Once u reaches a limit, a falling error that keeps its sign does not pull u off the limit.
  // The hold ends when the error no longer points past the limit, and a preload clears it.
  task automatic test_limit_hold();
    int fall[$] = '{60, 60, 52, 52, 52, 41, 41, 41, 30, 30, 30, 19, 19, 19, 9, 9, 9, 4, 4, 4};
    int high_limit;
    int raised_limit;
    int low_limit;
    int previous;
    int reversal;
    int released;
    int held_samples;
    int error_value;
    begin_test("limit_hold");
    cfg.bank0 <= regulate_bank();
    cfg.bank1 <= regulate_bank();
    hold_u(17000);
    vin_settle(1150);
    high_limit = u_max_of(int'(DutyMaxDefault), gain_of(1150));

    // Preload at the upper limit with the window 60 codes low
    repeat (12) sample_and_wait(code_for_error(60), 40);
    send_preload(high_limit, next_error(code_for_error(60)));
    wait_clocks(30);
    repeat (4) begin
      sample_and_wait(code_for_error(60), 40);
      check(last_word == high_limit && last_limited, $sformatf(
            "u %0d at its limit %0d before the fall", last_word, high_limit));
    end

    // Let the error fall in steps while it stays positive
    held_samples = 0;
    foreach (fall[n]) begin
      error_value = next_filter_error(code_for_error(fall[n]));
      sample_and_wait(code_for_error(fall[n]), 40);
      if (error_value > 0) begin
        held_samples++;
        check(last_word == high_limit && last_limited, $sformatf(
              "error %0d of %0d codes: u %0d left its limit %0d",
              error_value,
              fall[n],
              last_word,
              high_limit
              ));
      end
    end
    check(held_samples == fall.size(), $sformatf(
          "the error left the positive side after %0d samples", held_samples));
    $display("  upper limit %0d held over %0d samples of a falling error", high_limit,
             held_samples);

    // A small rise of the Vin code keeps the hold: u does not fall while the error stays positive
    vin_settle(1160);
    raised_limit = u_max_of(int'(DutyMaxDefault), gain_of(1160));
    previous = last_word;
    repeat (6) begin
      error_value = next_filter_error(code_for_error(4));
      sample_and_wait(code_for_error(4), 40);
      check(error_value > 0, "error not positive after the small rise of Vin");
      check(last_word >= previous && last_word <= raised_limit, $sformatf(
            "u %0d after %0d with the limit raised to %0d", last_word, previous, raised_limit));
      previous = last_word;
    end
    $display("  limit raised to %0d by ten Vin codes: u %0d", raised_limit, last_word);
    vin_settle(1150);
    sample_and_wait(code_for_error(4), 40);
    check(last_word == high_limit && last_limited, "u not back at the limit of 1150");

    // Turn the error negative: the hold ends and u leaves the limit
    reversal = 0;
    released = 0;
    for (int n = 0; n < 12; n++) begin
      if (reversal == 0 && next_filter_error(code_for_error(-60)) <= 0) reversal = n + 1;
      sample_and_wait(code_for_error(-60), 40);
      if (released == 0 && last_word < high_limit) released = n + 1;
    end
    check(reversal != 0 && released != 0 && released <= reversal + 2, $sformatf(
          "left the limit at sample %0d, error not positive from sample %0d", released, reversal));
    $display("  error not positive from sample %0d, u below its limit from sample %0d", reversal,
             released);

    // Hold again, then raise Vin: u neither follows the raised limit nor falls
    repeat (12) sample_and_wait(code_for_error(60), 40);
    send_preload(high_limit, next_error(code_for_error(60)));
    wait_clocks(30);
    repeat (3) sample_and_wait(code_for_error(60), 40);
    check(last_word == high_limit && last_limited, "u not at its limit before the rise of Vin");
    vin_settle(1300);
    raised_limit = u_max_of(int'(DutyMaxDefault), gain_of(1300));
    previous = last_word;
    sample_and_wait(code_for_error(60), 40);
    check(last_word >= previous && last_word < raised_limit && !last_limited, $sformatf(
          "u %0d after %0d with the raised limit %0d", last_word, previous, raised_limit));
    $display("  Vin raised: limit %0d, u %0d", raised_limit, last_word);

    // Back at the limit of 1150, preload below it at the same positive error
    vin_settle(1150);
    sample_and_wait(code_for_error(60), 40);
    check(last_word == high_limit && last_limited, "u not at its limit before the preload");
    send_preload(high_limit - 2000, next_error(code_for_error(60)));
    wait_clocks(30);
    sample_and_wait(code_for_error(60), 40);
    check(last_word == high_limit - 2000 && last_word_preload, $sformatf(
          "u %0d after a preload to %0d from the held limit", last_word, high_limit - 2000));
    repeat (4) begin
      sample_and_wait(code_for_error(60), 40);
      check(last_word < high_limit - 1990, $sformatf("u %0d back at the held limit", last_word));
    end

    // Lower limit: the error rises toward zero in steps while it stays negative
    duty_min <= duty_t'(12000);
    wait_clocks(8);
    low_limit = int'((longint'(12000) * longint'(gain_of(1150))) >>> 16);
    repeat (12) sample_and_wait(code_for_error(-60), 40);
    send_preload(low_limit, next_error(code_for_error(-60)));
    wait_clocks(30);
    held_samples = 0;
    foreach (fall[n]) begin
      error_value = next_filter_error(code_for_error(-fall[n]));
      sample_and_wait(code_for_error(-fall[n]), 40);
      if (error_value < 0) begin
        held_samples++;
        check(last_word == low_limit && !last_limited, $sformatf(
              "error %0d of %0d codes: u %0d left its lower limit %0d",
              error_value,
              -fall[n],
              last_word,
              low_limit
              ));
      end
    end
    check(held_samples == fall.size(), $sformatf(
          "the error left the negative side after %0d samples", held_samples));
    $display("  lower limit %0d held over %0d samples of a rising error", low_limit, held_samples);
    end_test();
  endtask

  // A pinned value is scaled in place of u, and the filter runs on
  task automatic test_pin();
    begin_test("pin");
    hold_u(20000);
    vin_settle(2500);
    pin_duty <= duty_t'(30000);
    pin <= 1'b1;
    repeat (4) sample_and_wait(code_for_error(0), 40);
    check(near_ideal(last_scaled, ideal_word(30000, 2500)), $sformatf(
          "pinned duty word %0d", last_scaled));
    check(last_word == 20000, "u moved while pinned");
    pin <= 1'b0;

    // pin toggled in the clocks around c + 6
    for (int offset = 3; offset <= 9; offset++) begin
      send_sample(code_for_error(random_range(-2, 2)));
      wait_clocks(offset - 1);
      pin <= 1'b1;
      pin_duty <= duty_t'(random_range(0, 65535));
      @(posedge clk_i);
      pin <= 1'b0;
      wait_clocks(40 - offset - 1);
    end
    end_test();
  endtask

  // Everything of the feed-forward at random against the model
  task automatic test_feed_random();
    int vin_code;
    begin_test("feed_random");
    cfg.bank0 <= random_bank(1'b1);
    cfg.bank1 <= random_bank(1'b1);
    vin_code = 3000;
    for (int n = 0; n < 3000; n++) begin
      int action = random_range(0, 99);
      if (action < 3) vin_hold <= ~vin_hold;
      else if (action < 5) vin_low <= aux_code_t'(random_range(0, 4095));
      else if (action < 7) cfg.vin_jump <= 12'(random_range(0, 600));
      else if (action < 10) pin <= ~pin;
      else if (action < 12) pin_duty <= duty_t'(random_range(0, 65535));
      else if (action < 14) begin
        duty_min <= duty_t'(random_range(0, 20000));
        duty_max <= duty_t'(random_range(10000, 65535));
      end else if (action < 16) cfg.bank_sel <= ~cfg.bank_sel;
      else if (action < 17) apply_reset(random_range(1, 3));
      if (random_range(0, 2) == 0) begin
        int kind = random_range(0, 19);
        if (kind == 0) send_aux(0);
        else if (kind == 1) send_aux(4095);
        else if (kind == 2) send_aux(random_range(0, 4095), AuxTemp);
        else if (kind == 3) send_aux(random_range(1, 4094), AuxVin, 1'b1);
        else if (kind == 4) send_aux(random_range(1, 4094));
        else begin
          vin_code += random_range(-120, 120);
          if (vin_code < 1) vin_code = 1;
          if (vin_code > 4094) vin_code = 4094;
          send_aux(vin_code);
        end
      end
      if (random_range(0, 9) == 0) begin
        wait_clocks(random_range(0, 30));
        send_preload(random_range(0, 65535), random_range(-(1 << 17), (1 << 17) - 1));
      end
      sample_and_wait(code_for_error(random_range(-12, 12)), random_range(Spacing, 70));
    end
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    string only;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", only)) only = "all";
    $display("qd_comp unit test, seed %0d, test %s", seed, only);

    rst_ni = 1'b0;
    default_config();
    wait_clocks(2);

    if (only == "all" || only == "directed") test_directed();
    if (only == "all" || only == "integrator") test_integrator();
    if (only == "all" || only == "random") test_random();
    if (only == "all" || only == "follow") test_follow();
    if (only == "all" || only == "swap") test_swap();
    if (only == "all" || only == "preload") test_preload();
    if (only == "all" || only == "clamp") test_clamp();
    if (only == "all" || only == "freeze") test_freeze();
    if (only == "all" || only == "reset") test_reset();
    if (only == "all" || only == "mixed") test_mixed();
    if (only == "all" || only == "window") test_window();
    if (only == "all" || only == "ripple") test_ripple();
    if (only == "all" || only == "feed_arithmetic") test_feed_arithmetic();
    if (only == "all" || only == "vin_sweep") test_vin_sweep();
    if (only == "all" || only == "vin_rails") test_vin_rails();
    if (only == "all" || only == "vin_jumps") test_vin_jumps();
    if (only == "all" || only == "vin_trend") test_vin_trend();
    if (only == "all" || only == "vin_hold") test_vin_hold();
    if (only == "all" || only == "input_limited") test_input_limited();
    if (only == "all" || only == "limit_step") test_limit_step();
    if (only == "all" || only == "limit_hold") test_limit_hold();
    if (only == "all" || only == "pin") test_pin();
    if (only == "all" || only == "feed_random") test_feed_random();

    if (tests_passed + tests_failed == 0) begin
      $display("no test named %s", only);
      tests_failed = 1;
    end
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
