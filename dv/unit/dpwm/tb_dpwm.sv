// DPWM unit testbench

module tb_dpwm;
  import qd_pkg::*;
  import tb_dpwm_pkg::*;

  // Reference model
  import "DPI-C" function void model_dpwm_reset();
  import "DPI-C" function void model_dpwm_cfg(
    int period,
    int dither_amp,
    int dither_step,
    int dither_en,
    int mode,
    int phase_en,
    int dead_rise,
    int dead_fall,
    int min_on,
    int min_off,
    int duty_min,
    int duty_max,
    int update_lead,
    int leb,
    int trim_limit
  );
  import "DPI-C" function void model_dpwm_duty(
    int valid,
    int duty,
    int tag,
    int due_valid,
    int due_tag
  );
  import "DPI-C" function void model_dpwm_phase(
    int phase,
    int trim,
    int offset
  );
  import "DPI-C" function void model_dpwm_gate(
    int kill,
    int cbc_limit,
    int force_on,
    int force_off,
    int diode_emulation,
    int zero_cross,
    int rearm,
    int active
  );
  import "DPI-C" function void model_dpwm_step();
  import "DPI-C" function longint model_dpwm_clock();
  import "DPI-C" function int model_dpwm_now();
  import "DPI-C" function int model_dpwm_master_start();
  import "DPI-C" function int model_dpwm_period();
  import "DPI-C" function int model_dpwm_master_index();
  import "DPI-C" function int model_dpwm_master_count();
  import "DPI-C" function int model_dpwm_hs();
  import "DPI-C" function int model_dpwm_ls();
  import "DPI-C" function int model_dpwm_hs_fine(int phase);
  import "DPI-C" function int model_dpwm_ls_fine(int phase);
  import "DPI-C" function int model_dpwm_drv_en();
  import "DPI-C" function int model_dpwm_next_duty(int phase);
  import "DPI-C" function int model_dpwm_next_tag(int phase);
  import "DPI-C" function int model_dpwm_next_write();
  import "DPI-C" function int model_dpwm_duty_in_use(int phase);
  import "DPI-C" function int model_dpwm_missed();
  import "DPI-C" function int model_dpwm_armed();
  import "DPI-C" function int model_dpwm_run();
  import "DPI-C" function int model_dpwm_period_start();
  import "DPI-C" function int model_dpwm_update();
  import "DPI-C" function int model_dpwm_rise_valid(int phase);
  import "DPI-C" function int model_dpwm_next_rise(int phase);
  import "DPI-C" function int model_dpwm_next_fall(int phase);
  import "DPI-C" function int model_dpwm_on_time(int phase);
  import "DPI-C" function int model_dpwm_effective(
    int phase,
    int which
  );
  import "DPI-C" function int model_dpwm_rise_cause(int phase);
  import "DPI-C" function longint model_dpwm_missed_count(int phase);
  import "DPI-C" function longint model_dpwm_pulse_count(int phase);
  import "DPI-C" function longint model_dpwm_delayed_count(int phase);
  import "DPI-C" function longint model_dpwm_left_out_count(int phase);
  import "DPI-C" function longint model_dpwm_crowded_count(int phase);
  import "DPI-C" function longint model_dpwm_changed_count(int phase);

  localparam int HalfPeriod = 1040;
  localparam int Phases = NumPhases;
  localparam int EffDr = 0;
  localparam int EffDf = 1;
  localparam int EffOnMin = 2;
  localparam int EffOffMin = 3;
  localparam int EffBlank = 4;

  // Clock and reset
  logic clk;
  logic rst_n;

  // Unit ports
  cfg_dpwm_t cfg;
  duty_word_t duty;
  trim_t [Phases-1:0] trim;
  offset_t [Phases-1:0] offset;
  phase_mask_t active;
  due_tag_t due;
  gate_ctrl_t gate;
  timebase_t timebase;
  phase_timing_t [Phases-1:0] timing;
  phase_mask_t hs;
  phase_mask_t ls;
  fine_t [Phases-1:0] hs_fine;
  fine_t [Phases-1:0] ls_fine;
  phase_mask_t drv_en;
  duty_t [Phases-1:0] next_duty;
  tag_t [Phases-1:0] next_tag;
  phase_mask_t next_write;
  duty_t [Phases-1:0] duty_in_use;
  phase_mask_t missed;
  phase_mask_t armed;

  qd_dpwm dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .duty_i      (duty),
      .trim_i      (trim),
      .offset_i    (offset),
      .active_i    (active),
      .due_i       (due),
      .gate_i      (gate),
      .timebase_o  (timebase),
      .timing_o    (timing),
      .hs_o        (hs),
      .ls_o        (ls),
      .hs_fine_o   (hs_fine),
      .ls_fine_o   (ls_fine),
      .drv_en_o    (drv_en),
      .next_duty_o (next_duty),
      .next_tag_o  (next_tag),
      .next_write_o(next_write),
      .duty_o      (duty_in_use),
      .missed_o    (missed),
      .armed_o     (armed)
  );

  // Clock number of the cycle that ends at the coming edge
  longint clock_q;

  // Model values of the current clock, for the other processes
  int m_master_count_q;
  int m_master_start_q;
  int m_period_q;
  int m_eff_q[Phases][5];
  int m_cause_q[Phases];

  // Edge cells and invariant checkers
  logic [Phases-1:0] hs_edge;
  logic [Phases-1:0] hs_level;
  longint hs_time[Phases];
  logic [3:0] hs_code[Phases];
  logic [Phases-1:0] ls_edge;
  logic [Phases-1:0] ls_level;
  longint ls_time[Phases];
  logic [3:0] ls_code[Phases];

  for (genvar k = 0; k < Phases; k++) begin : g_phase
    tb_edge_cell #(
        .Name($sformatf("phase %0d HS", k))
    ) u_hs_cell (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .cycle_i(clock_q),
        .gate_i (hs[k]),
        .fine_i (hs_fine[k]),
        .edge_o (hs_edge[k]),
        .level_o(hs_level[k]),
        .time_o (hs_time[k]),
        .code_o (hs_code[k])
    );

    tb_edge_cell #(
        .Name($sformatf("phase %0d LS", k))
    ) u_ls_cell (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .cycle_i(clock_q),
        .gate_i (ls[k]),
        .fine_i (ls_fine[k]),
        .edge_o (ls_edge[k]),
        .level_o(ls_level[k]),
        .time_o (ls_time[k]),
        .code_o (ls_code[k])
    );

    tb_phase_checker #(
        .Phase(k)
    ) u_checker (
        .clk_i     (clk),
        .rst_ni    (rst_n),
        .cycle_i   (clock_q),
        .hs_edge_i (hs_edge[k]),
        .hs_level_i(hs_level[k]),
        .hs_time_i (hs_time[k]),
        .ls_edge_i (ls_edge[k]),
        .ls_level_i(ls_level[k]),
        .ls_time_i (ls_time[k]),
        .kill_i    (gate.kill[k]),
        .force_on_i(gate.force_on[k]),
        .cause_i   (m_cause_q[k]),
        .dead_hs_i (m_eff_q[k][EffDr]),
        .dead_ls_i (m_eff_q[k][EffDf]),
        .min_on_i  (m_eff_q[k][EffOnMin]),
        .min_off_i (m_eff_q[k][EffOffMin])
    );
  end

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Model lockstep
  // ---------------------------------------------------------------------------

  // Compare one output against the model, formatting only a mismatch
  function automatic void expect_equal(string what, int index, longint seen, longint expected);
    if (seen == expected) begin
      check_pass();
    end else if (index < 0) begin
      check_fail($sformatf("clock %0d %s: unit %0d, model %0d", clock_q, what, seen, expected));
    end else begin
      check_fail($sformatf(
                 "clock %0d %s[%0d]: unit %0d, model %0d", clock_q, what, index, seen, expected));
    end
  endfunction

  // Compare every unit output of the current clock with the model
  function automatic void compare_outputs();
    expect_equal("timebase.now", -1, longint'(timebase.now), longint'(model_dpwm_now()));
    expect_equal("timebase.master_start", -1, longint'(timebase.master_start),
                 longint'(model_dpwm_master_start()));
    expect_equal("timebase.period", -1, longint'(timebase.period), longint'(model_dpwm_period()));
    expect_equal("timebase.master_index", -1, longint'(timebase.master_index),
                 longint'(model_dpwm_master_index()));
    expect_equal("hs_o", -1, longint'(hs), longint'(model_dpwm_hs()));
    expect_equal("ls_o", -1, longint'(ls), longint'(model_dpwm_ls()));
    expect_equal("drv_en_o", -1, longint'(drv_en), longint'(model_dpwm_drv_en()));
    expect_equal("next_write_o", -1, longint'(next_write), longint'(model_dpwm_next_write()));
    expect_equal("missed_o", -1, longint'(missed), longint'(model_dpwm_missed()));
    expect_equal("armed_o", -1, longint'(armed), longint'(model_dpwm_armed()));
    for (int k = 0; k < Phases; k++) begin
      expect_equal("hs_fine_o", k, longint'(hs_fine[k]), longint'(model_dpwm_hs_fine(k)));
      expect_equal("ls_fine_o", k, longint'(ls_fine[k]), longint'(model_dpwm_ls_fine(k)));
      expect_equal("next_duty_o", k, longint'(next_duty[k]), longint'(model_dpwm_next_duty(k)));
      expect_equal("next_tag_o", k, longint'(next_tag[k]), longint'(model_dpwm_next_tag(k)));
      expect_equal("duty_o", k, longint'(duty_in_use[k]), longint'(model_dpwm_duty_in_use(k)));
      expect_equal("timing_o.run", k, longint'(timing[k].run),
                   longint'((model_dpwm_run() >> k) & 1));
      expect_equal("timing_o.period_start", k, longint'(timing[k].period_start),
                   longint'((model_dpwm_period_start() >> k) & 1));
      expect_equal("timing_o.update", k, longint'(timing[k].update),
                   longint'((model_dpwm_update() >> k) & 1));
      expect_equal("timing_o.next_rise_valid", k, longint'(timing[k].next_rise_valid),
                   longint'(model_dpwm_rise_valid(k)));
      expect_equal("timing_o.next_fall_valid", k, longint'(timing[k].next_fall_valid),
                   longint'(model_dpwm_rise_valid(k)));
      expect_equal("timing_o.next_rise", k, longint'(timing[k].next_rise),
                   longint'(model_dpwm_next_rise(k)));
      expect_equal("timing_o.next_fall", k, longint'(timing[k].next_fall),
                   longint'(model_dpwm_next_fall(k)));
      expect_equal("timing_o.on_time", k, longint'(timing[k].on_time), longint'(model_dpwm_on_time(k
                   )));
    end
  endfunction

  // Pass the inputs of the current clock to the model
  function automatic void feed_model();
    model_dpwm_cfg(int'(cfg.period), int'(cfg.dither_amp), int'(cfg.dither_step),
                   int'(cfg.dither_en), int'(cfg.mode), int'(cfg.phase_en), int'(cfg.dead_rise),
                   int'(cfg.dead_fall), int'(cfg.min_on), int'(cfg.min_off), int'(cfg.duty_min),
                   int'(cfg.duty_max), int'(cfg.update_lead), int'(cfg.leb), int'(cfg.trim_limit));
    model_dpwm_duty(int'(duty.valid), int'(duty.duty), int'(duty.tag), int'(due.valid),
                    int'(due.tag));
    for (int k = 0; k < Phases; k++) model_dpwm_phase(k, int'(trim[k]), int'(offset[k]));
    model_dpwm_gate(int'(gate.kill), int'(gate.cbc_limit), int'(gate.force_on),
                    int'(gate.force_off), int'(gate.diode_emulation), int'(gate.zero_cross),
                    int'(gate.rearm), int'(active));
  endfunction

  // Missed-update pulses of the model over the test
  longint model_missed_total;

  // Print a window of clocks for debugging (+trace_from=, +trace_to=)
  longint trace_from;
  longint trace_to;

  // Print the ports and the model of the current clock
  function automatic void trace_clock();
    $display(
        "  trace %0d: hs %b/%b ls %b/%b kill %b act %b en %b cbc %b fon %b foff %b de %b zc %b",
        clock_q, hs, 6'(model_dpwm_hs()), ls, 6'(model_dpwm_ls()), gate.kill, active, cfg.phase_en,
        gate.cbc_limit, gate.force_on, gate.force_off, gate.diode_emulation, gate.zero_cross);
    $display("    run %b/%b upd %b/%b start %b/%b armed %b/%b drv %b/%b mc %0d", {
             timing[5].run, timing[4].run, timing[3].run, timing[2].run, timing[1].run,
             timing[0].run}, 6'(model_dpwm_run()), {
             timing[5].update, timing[4].update, timing[3].update, timing[2].update,
             timing[1].update, timing[0].update}, 6'(model_dpwm_update()), {
             timing[5].period_start, timing[4].period_start, timing[3].period_start,
             timing[2].period_start, timing[1].period_start, timing[0].period_start},
             6'(model_dpwm_period_start()), armed, 6'(model_dpwm_armed()), drv_en,
             6'(model_dpwm_drv_en()), model_dpwm_master_count());
  endfunction

  // On-times of the pulses that the model has scheduled and the gates have not yet ended
  int     model_on_queue   [Phases] [$];
  longint model_pulses_seen[Phases];

  // Compare, step the model and publish its new clock with nonblocking updates
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_dpwm_reset();
      clock_q <= 0;
      for (int k = 0; k < Phases; k++) begin
        model_on_queue[k].delete();
        model_pulses_seen[k] = 0;
      end
    end else begin
      if (clock_q >= trace_from && clock_q <= trace_to) trace_clock();
      compare_outputs();
      model_missed_total += longint'($countones(model_dpwm_missed()));
      feed_model();
      model_dpwm_step();
      for (int k = 0; k < Phases; k++) begin
        if (model_dpwm_pulse_count(k) != model_pulses_seen[k]) begin
          model_pulses_seen[k] = model_dpwm_pulse_count(k);
          model_on_queue[k].push_back(model_dpwm_on_time(k));
        end
      end
      clock_q <= clock_q + 1;
    end
    m_master_count_q <= model_dpwm_master_count();
    m_master_start_q <= model_dpwm_master_start();
    m_period_q       <= model_dpwm_period();
    for (int k = 0; k < Phases; k++) begin
      for (int w = 0; w < 5; w++) m_eff_q[k][w] <= model_dpwm_effective(k, w);
      m_cause_q[k] <= model_dpwm_rise_cause(k);
    end
  end

  // ---------------------------------------------------------------------------
  // Kill-to-gate measurement
  // ---------------------------------------------------------------------------

  longint kill_gate_max;
  longint kill_gate_max_all;
  longint kill_gate_min;
  longint kill_gate_events;
  int kill_gate_histogram[16];
  longint kill_start[Phases];
  logic [Phases-1:0] kill_prev;
  logic [Phases-1:0] kill_hs_high;
  logic [Phases-1:0] kill_ls_high;
  logic [3:0] kill_hs_code[Phases];
  logic [3:0] kill_ls_code[Phases];

  // Add one kill-to-gate figure, in fine steps from the start of the kill clock
  function automatic void record_kill_gate(longint fine_steps);
    kill_gate_events++;
    if (fine_steps > kill_gate_max) kill_gate_max = fine_steps;
    if (kill_gate_min < 0 || fine_steps < kill_gate_min) kill_gate_min = fine_steps;
    if (fine_steps >= 16 && fine_steps < 32) kill_gate_histogram[fine_steps-16]++;
    check(fine_steps >= 16 && fine_steps <= 31, $sformatf(
          "kill-to-gate %0d fine steps outside one clock plus the frozen code", fine_steps));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_prev    = '0;
      kill_hs_high = '0;
      kill_ls_high = '0;
    end else begin
      for (int k = 0; k < Phases; k++) begin
        // Measure the falls that the kill made, skipping edges from before it
        if (kill_hs_high[k] && hs_edge[k] && hs_time[k] >= (kill_start[k] + 1) * FineSteps) begin
          check(!hs_level[k] && hs_time[k] / FineSteps == kill_start[k] + 1, $sformatf(
                "phase %0d HS did not fall in the clock after the kill", k));
          check(hs_code[k] == kill_hs_code[k], $sformatf(
                "phase %0d HS kill fall carries code %0d, frozen code was %0d",
                k,
                hs_code[k],
                kill_hs_code[k]
                ));
          record_kill_gate(hs_time[k] - kill_start[k] * FineSteps);
          kill_hs_high[k] = 1'b0;
        end
        if (kill_ls_high[k] && ls_edge[k] && ls_time[k] >= (kill_start[k] + 1) * FineSteps) begin
          check(!ls_level[k] && ls_time[k] / FineSteps == kill_start[k] + 1, $sformatf(
                "phase %0d LS did not fall in the clock after the kill", k));
          check(ls_code[k] == kill_ls_code[k], $sformatf(
                "phase %0d LS kill fall carries code %0d, frozen code was %0d",
                k,
                ls_code[k],
                kill_ls_code[k]
                ));
          record_kill_gate(ls_time[k] - kill_start[k] * FineSteps);
          kill_ls_high[k] = 1'b0;
        end
        if ((kill_hs_high[k] || kill_ls_high[k]) && clock_q > kill_start[k] + 3) begin
          check(1'b0, $sformatf("phase %0d gate still high three clocks after the kill", k));
          kill_hs_high[k] = 1'b0;
          kill_ls_high[k] = 1'b0;
        end

        // Note a new kill, the gates it finds high and their codes
        if (gate.kill[k] && !kill_prev[k]) begin
          kill_start[k]   = clock_q;
          kill_hs_high[k] = hs[k];
          kill_ls_high[k] = ls[k];
          kill_hs_code[k] = hs_fine[k];
          kill_ls_code[k] = ls_fine[k];
        end
      end
      kill_prev = gate.kill;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-pulse on-time and volt-second windows
  // ---------------------------------------------------------------------------

  bit     pulse_check_on;
  longint pulse_checked;
  longint pulse_error_max;
  longint pulse_error_max_all;
  longint pulse_rise          [Phases];
  bit     vs_waiting          [Phases];
  bit     vs_counting         [Phases];
  longint vs_boundary         [Phases] [$];
  longint vs_on               [Phases] [$];
  real    vs_error_max_all;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < Phases; k++) pulse_rise[k] = -1;
    end else begin
      for (int k = 0; k < Phases; k++) begin
        // Note a boundary for the open window
        if (timing[k].period_start && (vs_waiting[k] || vs_counting[k])) begin
          vs_waiting[k]  = 1'b0;
          vs_counting[k] = 1'b1;
          vs_boundary[k].push_back(clock_q);
        end

        // Measure each HS pulse against the model's scheduled on-time
        if (hs_edge[k] && hs_level[k]) pulse_rise[k] = hs_time[k];
        if (hs_edge[k] && !hs_level[k] && pulse_rise[k] >= 0) begin
          longint width;
          longint expected;
          width = hs_time[k] - pulse_rise[k];
          if (pulse_check_on) begin
            if (model_on_queue[k].size() == 0) begin
              check(1'b0, $sformatf(
                    "phase %0d HS pulse of %0d fine steps the model did not schedule", k, width));
            end else begin
              expected = longint'(model_on_queue[k].pop_front());
              if ((width > expected ? width - expected : expected - width) > pulse_error_max)
                pulse_error_max = width > expected ? width - expected : expected - width;
              pulse_checked++;
              check(width == expected, $sformatf(
                    "phase %0d pulse at %s lasts %0d fine steps, model %0d",
                    k,
                    fine_str(
                        pulse_rise[k]
                    ),
                    width,
                    expected
                    ));
            end
          end
          if (vs_counting[k] && vs_boundary[k].size() > 0 &&
              pulse_rise[k] >= vs_boundary[k][0] * FineSteps)
            vs_on[k].push_back(width);
          pulse_rise[k] = -1;
        end
      end
    end
  end

  // Open a volt-second window at the next boundary of every phase
  function automatic void vs_open();
    for (int k = 0; k < Phases; k++) begin
      vs_waiting[k]  = 1'b1;
      vs_counting[k] = 1'b0;
      vs_boundary[k].delete();
      vs_on[k].delete();
    end
  endfunction

  // Close the window: the pulses of its periods carry the duty times its length, less rounding
  function automatic void vs_close(string label, int duty_value);
    real worst;
    int  shortest;
    worst    = 0.0;
    shortest = -1;
    for (int k = 0; k < Phases; k++) begin
      int     count;
      longint on_sum;
      longint error_scaled;
      count = vs_boundary[k].size() - 1;
      if (vs_on[k].size() < count) count = vs_on[k].size();
      check(count >= 3, $sformatf("%s: phase %0d window holds only %0d periods", label, k, count));
      if (count < 1) continue;
      if (shortest < 0 || count < shortest) shortest = count;
      on_sum = 0;
      for (int i = 0; i < count; i++) on_sum += vs_on[k][i];
      check(duty_in_use[k] == duty_t'(duty_value), $sformatf(
            "%s: phase %0d duty in use %0d, expected %0d", label, k, duty_in_use[k], duty_value));

      // Compare in 1/65536 fine step: each on-time is floored once, so the sum may fall short by
      // less than one fine step per period and must never exceed the ideal
      error_scaled = on_sum * 65536 -
          longint'(duty_value) * FineSteps * (vs_boundary[k][count] - vs_boundary[k][0]);
      check(error_scaled <= 0 && error_scaled > -65536 * longint'(count), $sformatf(
            "%s: phase %0d volt-second error %.2f fine steps over %0d periods",
            label,
            k,
            real'(error_scaled) / 65536.0,
            count
            ));
      if (-real'(error_scaled) / 65536.0 > worst) worst = -real'(error_scaled) / 65536.0;
    end
    if (worst > vs_error_max_all) vs_error_max_all = worst;
    $display("  %s: largest volt-second error %.2f fine steps, windows of %0d periods or more",
             label, worst, shortest);
    for (int k = 0; k < Phases; k++) begin
      vs_waiting[k]  = 1'b0;
      vs_counting[k] = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Duty and due-tag stream
  // ---------------------------------------------------------------------------

  // Grid requests at P/24 + i P/12, with the result coming 14 clocks after the
  // request plus the converter latency, and the due tag 57 clocks after it
  typedef struct {
    longint at;
    int     value;
    int     tag;
  } duty_event_t;

  bit          engine_on;
  int          first_clock_duty;
  phase_mask_t first_clock_kill;
  int          duty_target;
  int          duty_jitter;
  int          latency_spread;
  int          extra_latency;
  longint      drop_from;
  longint      drop_until;
  int          engine_seed;
  bit          engine_reseed;
  int          tag_counter;
  longint      last_duty_at;
  longint      requests_made;
  longint      duties_dropped;
  duty_event_t duty_events      [$];
  duty_event_t due_events       [$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      duty <= '0;
      if (first_clock_duty >= 0) begin
        duty.valid <= 1'b1;
        duty.duty  <= duty_t'(first_clock_duty);
      end
      due <= '0;
      duty_events.delete();
      due_events.delete();
      tag_counter  = 0;
      last_duty_at = -1;
    end else begin
      int          spacing;
      int          first;
      int          position;
      int          value;
      duty_event_t event_item;

      if (engine_reseed) begin
        process::self().srandom(engine_seed);
        engine_reseed = 1'b0;
      end

      // Make a request on the grid
      spacing  = m_period_q / GridPoints;
      first    = m_period_q / (2 * GridPoints);
      position = m_master_count_q - first;
      if (engine_on && position >= 0 && position % spacing == 0 &&
          position / spacing < GridPoints) begin
        event_item.at = clock_q + 14 + longint'($urandom_range(latency_spread, 0)) +
            longint'(extra_latency);
        if (event_item.at <= last_duty_at) event_item.at = last_duty_at + 1;
        value = duty_target;
        if (duty_jitter > 0) value += int'($urandom_range(2 * duty_jitter, 0)) - duty_jitter;
        if (value < 0) value = 0;
        if (value > 65535) value = 65535;
        event_item.value = value;
        event_item.tag   = tag_counter;
        if (event_item.at >= drop_from && event_item.at < drop_until) begin
          duties_dropped++;
        end else begin
          duty_events.push_back(event_item);
          last_duty_at = event_item.at;
        end
        event_item.at = clock_q + 57;
        due_events.push_back(event_item);
        tag_counter = (tag_counter + 1) % 256;
        requests_made++;
      end

      // Drive the next clock
      duty.valid <= 1'b0;
      if (duty_events.size() > 0 && duty_events[0].at <= clock_q + 1) begin
        duty.valid <= 1'b1;
        duty.duty  <= duty_t'(duty_events[0].value);
        duty.tag   <= tag_t'(duty_events[0].tag);
        void'(duty_events.pop_front());
      end
      if (due_events.size() > 0 && due_events[0].at <= clock_q + 1) begin
        due.valid <= 1'b1;
        due.tag   <= tag_t'(due_events[0].tag);
        void'(due_events.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration commit, one clock after a master start
  // ---------------------------------------------------------------------------

  cfg_dpwm_t cfg_shadow;
  bit        commit_request;

  always @(posedge clk) begin
    if (rst_n && commit_request && m_master_start_q != 0) begin
      cfg <= cfg_shadow;
      commit_request = 1'b0;
    end
  end

  // Count missed-update pulses seen at the ports
  longint dut_missed_total;
  always @(posedge clk) begin
    if (rst_n) for (int k = 0; k < Phases; k++) if (missed[k]) dut_missed_total++;
  end

  // ---------------------------------------------------------------------------
  // Gate control driver
  // ---------------------------------------------------------------------------

  // Each request is active in clocks from ... until - 1 of the model count
  longint kill_from[Phases];
  longint kill_until[Phases];
  longint cbc_from[Phases];
  longint cbc_until[Phases];
  longint force_on_from[Phases];
  longint force_on_until[Phases];
  longint force_off_from[Phases];
  longint force_off_until[Phases];
  longint zero_cross_from[Phases];
  longint zero_cross_until[Phases];
  longint rearm_from;
  longint rearm_until;
  phase_mask_t diode_mask;

  // Clear every gate request
  function automatic void clear_gate_requests();
    for (int k = 0; k < Phases; k++) begin
      kill_from[k]        = 0;
      kill_until[k]       = 0;
      cbc_from[k]         = 0;
      cbc_until[k]        = 0;
      force_on_from[k]    = 0;
      force_on_until[k]   = 0;
      force_off_from[k]   = 0;
      force_off_until[k]  = 0;
      zero_cross_from[k]  = 0;
      zero_cross_until[k] = 0;
    end
    rearm_from  = 0;
    rearm_until = 0;
    diode_mask  = '0;
  endfunction

  // Tell whether a clock lies in a request window
  function automatic bit in_window(longint clock, longint from, longint stop);
    return clock >= from && clock < stop;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate      <= '0;
      gate.kill <= first_clock_kill;
    end else begin
      longint next_clock;
      next_clock = clock_q + 1;
      for (int k = 0; k < Phases; k++) begin
        gate.kill[k]       <= in_window(next_clock, kill_from[k], kill_until[k]);
        gate.cbc_limit[k]  <= in_window(next_clock, cbc_from[k], cbc_until[k]);
        gate.force_on[k]   <= in_window(next_clock, force_on_from[k], force_on_until[k]);
        gate.force_off[k]  <= in_window(next_clock, force_off_from[k], force_off_until[k]);
        gate.zero_cross[k] <= in_window(next_clock, zero_cross_from[k], zero_cross_until[k]);
      end
      gate.diode_emulation <= diode_mask;
      gate.rearm           <= in_window(next_clock, rearm_from, rearm_until);
    end
  end

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------

  int    tests_passed;
  int    tests_failed;
  string test_name;
  string test_filter;

  // Register reset values of the configuration
  function automatic cfg_dpwm_t default_cfg();
    cfg_dpwm_t c;
    c             = '0;
    c.period      = period_t'(1200);
    c.mode        = ModeTrailing;
    c.phase_en    = '1;
    c.dead_rise   = dead_t'(96);
    c.dead_fall   = dead_t'(64);
    c.min_on      = min_time_t'(320);
    c.min_off     = min_time_t'(320);
    c.duty_min    = '0;
    c.duty_max    = duty_t'(45875);
    c.update_lead = 8'd32;
    c.leb         = min_time_t'(320);
    c.trim_limit  = 15'd2048;
    return c;
  endfunction

  // Let clocks pass; the caller then stands in the middle of a clock
  task automatic step(int clocks);
    repeat (clocks) @(posedge clk);
    #1;
  endtask

  // Let master periods pass
  task automatic step_masters(int count);
    repeat (count) begin
      do step(1); while (m_master_start_q == 0);
    end
  endtask

  // Wait for a rising HS of a phase; the caller stands in the clock after it
  task automatic wait_hs_rise(int k);
    logic previous;
    previous = hs[k];
    forever begin
      step(1);
      if (hs[k] && !previous) break;
      previous = hs[k];
    end
  endtask

  // Wait for a period start of a phase
  task automatic wait_period_start(int k);
    do step(1); while (!timing[k].period_start);
  endtask

  // Commit a configuration one clock after the next master start
  task automatic commit(cfg_dpwm_t c);
    cfg_shadow     = c;
    commit_request = 1'b1;
    while (commit_request) step(1);
    step(1);
  endtask

  // Spread the offsets evenly over the given phases
  task automatic even_offsets(int count);
    for (int k = 0; k < Phases; k++) offset[k] = offset_t'((k % count) * 65536 / count);
  endtask

  // Put the unit in reset for a few clocks at a time that is not a clock edge
  task automatic pulse_reset(int clocks, int delay_ps);
    #(delay_ps);
    rst_n = 1'b0;
    repeat (clocks) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    step(1);
    first_clock_duty = -1;
    first_clock_kill = '0;
  endtask

  // Start a test from reset with the given configuration
  task automatic start_test(string name, cfg_dpwm_t c);
    test_name = name;
    #(HalfPeriod / 3);
    rst_n = 1'b0;
    clear_test();
    clear_gate_requests();
    cfg            = c;
    commit_request = 1'b0;
    active         = '1;
    even_offsets(Phases);
    for (int k = 0; k < Phases; k++) trim[k] = '0;
    engine_on          = 1'b1;
    duty_target        = 20000;
    duty_jitter        = 0;
    latency_spread     = 26;
    extra_latency      = 0;
    drop_from          = 0;
    drop_until         = 0;
    requests_made      = 0;
    duties_dropped     = 0;
    dut_missed_total   = 0;
    model_missed_total = 0;
    kill_gate_max      = -1;
    kill_gate_min      = -1;
    kill_gate_events   = 0;
    foreach (kill_gate_histogram[i]) kill_gate_histogram[i] = 0;
    pulse_check_on  = 1'b0;
    pulse_checked   = 0;
    pulse_error_max = 0;
    for (int k = 0; k < Phases; k++) begin
      vs_waiting[k]  = 1'b0;
      vs_counting[k] = 1'b0;
    end
    $display("[%0t] test %s", $time, name);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    step(1);
  endtask

  // Sum a model total over the phases
  function automatic longint model_total(int which);
    longint total;
    total = 0;
    for (int k = 0; k < Phases; k++) begin
      case (which)
        0: total += model_dpwm_missed_count(k);
        1: total += model_dpwm_pulse_count(k);
        2: total += model_dpwm_delayed_count(k);
        3: total += model_dpwm_left_out_count(k);
        default: total += model_dpwm_crowded_count(k);
      endcase
    end
    return total;
  endfunction

  // Close a test with its figures and verdict
  task automatic finish_test();
    longint pulses;
    longint kill_cuts;
    longint min_on;
    longint min_off;
    pulses    = 0;
    kill_cuts = 0;
    min_on    = -1;
    min_off   = -1;
    for (int k = 0; k < Phases; k++) begin
      pulses += stat_pulses[k];
      kill_cuts += stat_kill_cuts[k];
      if (stat_min_on[k] >= 0 && (min_on < 0 || stat_min_on[k] < min_on)) min_on = stat_min_on[k];
      if (stat_min_off[k] >= 0 && (min_off < 0 || stat_min_off[k] < min_off))
        min_off = stat_min_off[k];
    end
    check(pulses > 0, "no HS pulse in the whole test");
    $display("  clocks %0d, HS pulses %0d, cut by kill %0d, shortest pulse %0d, shortest off %0d",
             clock_q, pulses, kill_cuts, min_on, min_off);
    $display("  scheduled %0d, delayed boundaries %0d, left-out boundaries %0d, crowded %0d",
             model_total(1), model_total(2), model_total(3), model_total(4));
    $display("  missed updates: unit %0d, model %0d", dut_missed_total, model_total(0));
    if (kill_gate_max > kill_gate_max_all) kill_gate_max_all = kill_gate_max;
    if (kill_gate_events > 0)
      $display(
          "  kill-to-gate over %0d falls: %0d to %0d fine steps",
          kill_gate_events,
          kill_gate_min,
          kill_gate_max
      );
    if (error_count == 0) begin
      tests_passed++;
      $display("  PASS %s (%0d checks)", test_name, check_count);
    end else begin
      tests_failed++;
      $display("  FAIL %s (%0d of %0d checks failed)", test_name, error_count, check_count);
    end
  endtask

  // Tell whether a test is selected
  function automatic bit selected(string name);
    return test_filter == "" || test_filter == name;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------

  // Run every duty of a sweep in one modulation mode
  task automatic test_mode(pwm_mode_e mode, string name);
    cfg_dpwm_t c;
    int duties[8] = '{0, 100, 5000, 20000, 33000, 45875, 65535, 12345};
    c      = default_cfg();
    c.mode = mode;
    start_test(name, c);
    for (int k = 0; k < Phases; k++) trim[k] = trim_t'(k * 300 - 700);
    foreach (duties[i]) begin
      duty_target = duties[i];
      step_masters(3);
      $display("  duty %0d: clock %0d, %0d errors", duties[i], clock_q, error_count);
    end
    for (int k = 0; k < Phases; k++)
      check(model_dpwm_pulse_count(k) > 0, $sformatf("phase %0d scheduled no pulse", k));
  endtask

  // Follow the dither triangle of the timebase
  task automatic test_dither();
    cfg_dpwm_t c;
    int expected[14] = '{
        1200,
        1216,
        1232,
        1248,
        1232,
        1216,
        1200,
        1184,
        1168,
        1152,
        1168,
        1184,
        1200,
        1216
    };
    longint last_start;
    int previous;
    c             = default_cfg();
    c.dither_en   = 1'b1;
    c.dither_amp  = 6'd48;
    c.dither_step = 6'd16;
    start_test("dither", c);
    duty_target = 30000;
    last_start  = -1;

    // Check the triangle of the worked example, period by period
    for (int m = 0; m < 14; m++) begin
      while (!timebase.master_start) step(1);
      check(timebase.period == period_t'(expected[m]), $sformatf(
            "master period %0d lasts %0d, expected %0d", m, timebase.period, expected[m]));
      if (last_start >= 0)
        check(clock_q - last_start == longint'(expected[m-1]), $sformatf(
              "master period %0d measured %0d clocks, expected %0d",
              m - 1,
              clock_q - last_start,
              expected[m-1]
              ));
      last_start = clock_q;
      step(1);
    end
    $display("  triangle followed over 14 master periods, %0d errors", error_count);

    // Raise the amplitude past its limit with an odd step
    c.dither_amp  = 6'd63;
    c.dither_step = 6'd20;
    commit(c);
    previous = int'(timebase.period);
    for (int m = 0; m < 16; m++) begin
      while (!timebase.master_start) step(1);
      check(timebase.period >= 1152 && timebase.period <= 1248, $sformatf(
            "dithered period %0d outside 1152 to 1248", timebase.period));
      check(int'(timebase.period) - previous <= 20 && previous - int'(timebase.period) <= 20,
            $sformatf("period moved from %0d to %0d", previous, timebase.period));
      previous = int'(timebase.period);
      step(1);
    end

    // Lower the amplitude while the offset is high, then switch dither off
    c.dither_amp  = 6'd10;
    c.dither_step = 6'd3;
    commit(c);
    step_masters(6);
    c.dither_en = 1'b0;
    commit(c);
    step_masters(3);
    check(timebase.period == period_t'(1200), "period not back to 1200 after dither off");
  endtask

  // Move offsets by small and large steps
  task automatic test_offset();
    cfg_dpwm_t c;
    longint delayed_before;
    c = default_cfg();
    start_test("offset_change", c);
    duty_target = 45875;
    step_masters(3);

    // Step one phase by 1/64 period per master period
    for (int i = 0; i < 4; i++) begin
      offset[1] = offset[1] + offset_t'(1024);
      step_masters(1);
    end
    for (int i = 0; i < 4; i++) begin
      offset[1] = offset[1] - offset_t'(1024);
      step_masters(1);
    end

    // Move one phase much later, then much earlier, then back
    offset[2] = offset_t'(60000);
    step_masters(3);
    offset[2] = offset_t'(5000);
    step_masters(3);
    offset[2] = offset_t'(21845);
    step_masters(3);

    // Move a phase earlier by a third of a period at a long duty
    delayed_before = model_total(2);
    offset[3] = offset_t'(12000);
    step_masters(3);
    check(model_total(2) > delayed_before, "earlier offset delayed no boundary");

    // Change every offset at once within the plan clock
    while (m_master_count_q != 1) step(1);
    for (int k = 0; k < Phases; k++) offset[k] = offset_t'($urandom_range(65535, 0));
    step(1);
    for (int k = 0; k < Phases; k++) offset[k] = offset_t'($urandom_range(65535, 0));
    step_masters(4);
    check(model_total(3) > 0, "no boundary was left out");
    check(model_total(2) > 0, "no boundary was delayed");
  endtask

  // Change the period up and down at a long duty
  task automatic test_period();
    cfg_dpwm_t c;
    int periods[7] = '{700, 1500, 512, 2047, 1200, 600, 1000};
    c = default_cfg();
    start_test("period_change", c);
    duty_target = 45875;
    step_masters(3);
    foreach (periods[i]) begin
      c.period = period_t'(periods[i]);
      commit(c);
      step_masters(3);
      check(timebase.period == period_t'(periods[i]), $sformatf(
            "period %0d after its commit, expected %0d", timebase.period, periods[i]));
    end
    check(model_total(2) > 0, "no boundary was delayed");
  endtask

  // Shed and add phases by the active mask and by phase_en
  task automatic test_mask();
    cfg_dpwm_t c;
    longint shed_clock;
    bit rise_while_shed;
    c = default_cfg();
    start_test("mask_change", c);
    duty_target = 30000;
    step_masters(3);

    // Shed a phase in the middle of its pulse
    wait_hs_rise(3);
    step(5);
    active[3]       = 1'b0;
    shed_clock      = clock_q;
    rise_while_shed = 1'b0;
    step(1);
    check(hs[3], "phase 3 HS cut by the shed instead of finishing its pulse");
    repeat (3 * 1200) begin
      step(1);
      if (hs[3] && clock_q > shed_clock + 2000) rise_while_shed = 1'b1;
      if (clock_q > shed_clock + 2) check(!ls[3], "phase 3 LS on after the shed");
    end
    check(!rise_while_shed, "phase 3 HS rose while shed");
    check(!drv_en[3], "phase 3 driver still enabled while shed");

    // Add it back at a random clock
    step($urandom_range(900, 0));
    active[3] = 1'b1;
    step_masters(3);
    check(model_dpwm_pulse_count(3) > 0, "phase 3 did not restart");

    // Shed two phases through phase_en and bring them back
    c.phase_en = 6'b101101;
    commit(c);
    step_masters(3);
    c.phase_en = '1;
    commit(c);
    step_masters(3);

    // Shed for three clocks inside the schedule window of an update point
    while (!timing[2].update) step(1);
    step(2);
    active[2] = 1'b0;
    step(3);
    active[2] = 1'b1;
    step_masters(3);

    // Shed in the clock in which a scheduled turn-on leaves its queue, and one clock later
    for (int i = 0; i < 4; i++) begin
      int distance;
      distance = 0;
      while (distance < 3 || distance > 1500) begin
        step(1);
        distance = (timing[5].next_rise_valid && !hs[5]) ?
            int'(16'((longint'(timing[5].next_rise) >> 4) - clock_q)) : 0;
      end
      step(distance - 1 + i % 2);
      active[5] = 1'b0;
      step(1);
      active[5] = 1'b1;
      step_masters(2);
    end

    // Shed while the LS is on, and shed all phases at once
    while (!(ls[4] && !hs[4])) step(1);
    active = 6'b101111;
    step(700);
    active = '0;
    step(1500);
    active = '1;
    step_masters(3);
  endtask

  // Changes that would shorten a pulse below its minimum
  task automatic test_min_on();
    cfg_dpwm_t c;
    longint delayed_before;
    c      = default_cfg();
    c.mode = ModeLeading;
    start_test("min_on_boundary_delay", c);
    duty_target = 40000;
    step_masters(3);

    // Leading to trailing puts the new turn-on on the old turn-off
    delayed_before = model_total(2);
    c.mode = ModeTrailing;
    commit(c);
    step_masters(3);
    check(model_total(2) > delayed_before, "leading to trailing delayed no boundary");

    // Trailing to dual, dual to leading, and the unused mode value
    c.mode = ModeDual;
    commit(c);
    step_masters(3);
    c.mode = pwm_mode_e'(2'd3);
    commit(c);
    step_masters(2);
    c.mode = ModeLeading;
    commit(c);
    step_masters(3);

    // Leading to trailing with long minimum times cuts the pulse to on_min
    c.min_on  = min_time_t'(1600);
    c.min_off = min_time_t'(2000);
    commit(c);
    duty_target = 8000;
    step_masters(3);
    for (int k = 0; k < Phases; k++) stat_min_on[k] = -1;
    c.mode = ModeTrailing;
    commit(c);
    step_masters(2);
    begin
      bit cut_to_min;
      cut_to_min = 1'b0;
      for (int k = 0; k < Phases; k++) if (stat_min_on[k] == 1600) cut_to_min = 1'b1;
      check(cut_to_min, "no delayed pulse was cut to exactly on_min");
    end
    delayed_before = model_total(2);

    // An earlier offset at a duty near the off-time clamp
    duty_target = 60000;
    c.duty_max = 16'hFFFF;
    commit(c);
    step_masters(2);
    for (int k = 0; k < Phases; k++) offset[k] = offset[k] - offset_t'(9000);
    step_masters(3);
    check(model_total(2) > delayed_before, "earlier offsets delayed no boundary");
  endtask

  // Late and missing duty words
  task automatic test_missed();
    cfg_dpwm_t c;
    longint missed_before;
    c = default_cfg();
    start_test("missed_update", c);
    duty_target = 20000;
    duty_jitter = 3000;
    step_masters(4);
    check(dut_missed_total == 0, "missed update in fault-free operation");

    // Drop every result for a quarter period
    drop_from  = clock_q + 10;
    drop_until = clock_q + 310;
    step_masters(2);
    missed_before = dut_missed_total;
    check(missed_before > 0, "dropped results missed no update");
    $display("  dropped %0d results, %0d missed updates", duties_dropped, missed_before);

    // Make results late for two master periods
    extra_latency = 100;
    step_masters(2);
    extra_latency = 0;
    step_masters(2);
    check(dut_missed_total > missed_before, "late results missed no update");
    $display("  late results, %0d missed updates in all", dut_missed_total);

    // Stop the results altogether for one master period
    engine_on = 1'b0;
    step_masters(1);
    engine_on = 1'b1;
    step_masters(3);
    check(dut_missed_total == model_missed_total, $sformatf(
          "missed updates: unit %0d, model %0d", dut_missed_total, model_missed_total));
  endtask

  // Kill released away from a boundary with the duty at its clamp
  task automatic test_kill_release();
    cfg_dpwm_t c;
    int preload;
    longint expected_on;
    bit [Phases-1:0] first_seen;
    bit [Phases-1:0] rising;
    longint rise_time[Phases];
    c = default_cfg();
    start_test("kill_release", c);
    preload = 5000;
    expected_on = (longint'(preload) * 1200) >> 12;

    for (int round = 0; round < 3; round++) begin
      duty_target = 65535;
      step_masters(3);

      // Kill every phase in the middle of a phase 0 pulse
      wait_hs_rise(0);
      step(3 + $urandom_range(40, 0));
      for (int k = 0; k < Phases; k++) begin
        kill_from[k]  = clock_q + 1;
        kill_until[k] = clock_q + 1 + 60 + $urandom_range(200, 0);
      end
      step(1);

      // Release 37 clocks after a phase 0 start, which is no boundary
      wait_period_start(0);
      for (int k = 0; k < Phases; k++) kill_until[k] = clock_q + 37;
      step(37);
      check(gate.kill == '0, "kill still high at the release");
      check(timing[0].period_start == 1'b0, "release fell on a boundary");

      // Stale results keep arriving, then the preload takes over, then rearm
      step(100);
      check(armed == '0, "a channel armed without rearm");
      check(hs == '0, "HS on before rearm");
      duty_target = preload;
      step(120);
      rearm_from  = clock_q + 1;
      rearm_until = clock_q + 2;

      // Follow every phase to its first pulse after the re-arm
      first_seen  = '0;
      rising      = '0;
      repeat (3 * 1200) begin
        step(1);
        for (int k = 0; k < Phases; k++) begin
          if (hs[k] && !armed[k]) check(1'b0, $sformatf("phase %0d HS on while not armed", k));
          if (hs_edge[k] && hs_level[k] && !first_seen[k] && !rising[k]) begin
            rising[k]    = 1'b1;
            rise_time[k] = hs_time[k];
          end else if (hs_edge[k] && !hs_level[k] && rising[k] && !first_seen[k]) begin
            first_seen[k] = 1'b1;
            check(hs_time[k] - rise_time[k] == expected_on, $sformatf(
                  "phase %0d first pulse after re-arm lasts %0d fine steps, expected %0d",
                  k,
                  hs_time[k] - rise_time[k],
                  expected_on
                  ));
          end
        end
      end
      check(first_seen == '1, $sformatf("phases %b did not restart", ~first_seen));
      check(armed == '1, "not every channel re-armed");
      for (int k = 0; k < Phases; k++)
      check(duty_in_use[k] == duty_t'(preload), $sformatf(
            "phase %0d duty in use %0d after restart, expected %0d", k, duty_in_use[k], preload));
      $display("  round %0d restarted at clock %0d, %0d errors", round, clock_q, error_count);
    end
  endtask

  // Re-arm every killed channel some clocks after the kill window
  task automatic rearm_after(int clocks);
    step(clocks);
    rearm_from  = clock_q + 1;
    rearm_until = clock_q + 2;
  endtask

  // Kills at random clocks and just before scheduled edges, with the fine codes frozen
  task automatic test_kill_freeze();
    cfg_dpwm_t c;
    int k;
    longint target;
    longint edge_clock;
    c           = default_cfg();
    c.mode      = ModeDual;
    c.dead_rise = dead_t'(101);
    c.dead_fall = dead_t'(67);
    start_test("kill_fine_freeze", c);
    duty_target = 23456;
    duty_jitter = 3000;
    step_masters(3);

    // Kill at random clocks
    for (int i = 0; i < 40; i++) begin
      step(50 + $urandom_range(650, 0));
      k = $urandom_range(Phases - 1, 0);
      kill_from[k] = clock_q + 1;
      kill_until[k] = clock_q + 1 + $urandom_range(6, 1);
      rearm_after(10);
    end
    step_masters(2);

    // Kill in the clock before a scheduled HS turn-on or turn-off
    for (int i = 0; i < 24; i++) begin
      int distance;
      k = i % Phases;
      distance = 0;
      while (distance < 3 || distance > 1500) begin
        step(1);
        target   = (i % 2 == 1) ? longint'(timing[k].next_rise) : longint'(timing[k].next_fall);
        distance = timing[k].next_rise_valid ? int'(16'((target >> 4) - clock_q)) : 0;
      end
      edge_clock    = clock_q + distance;
      kill_from[k]  = edge_clock - 1;
      kill_until[k] = edge_clock + 2;
      step(distance + 3);
      rearm_after(5);
      step_masters(1);
    end
    check(kill_gate_events > 20, $sformatf("only %0d kill falls measured", kill_gate_events));
    $display("  kill-to-gate histogram, 16 + code: %p", kill_gate_histogram);
  endtask

  // Cycle-by-cycle truncation before and after the blanking
  task automatic test_truncation();
    cfg_dpwm_t c;
    longint rise_clock;
    longint cuts;
    c     = default_cfg();
    c.leb = min_time_t'(640);
    start_test("truncation", c);
    duty_target = 40000;
    step_masters(3);

    // A limit inside the blanking does not cut
    wait_hs_rise(0);
    cbc_from[0]  = clock_q + 1;
    cbc_until[0] = clock_q + 4;
    step(10);
    check(hs[0], "phase 0 cut inside the blanking");

    // A limit after the blanking cuts and holds the HS off to the next turn-on
    step(80);
    cbc_from[0]  = clock_q + 1;
    cbc_until[0] = clock_q + 2;
    step(3);
    check(!hs[0], "phase 0 not cut after the blanking");
    while (!timing[0].period_start) begin
      check(!hs[0], "phase 0 HS back on before its next turn-on");
      step(1);
    end

    // A limit held over whole periods cuts every pulse at the blanking
    cbc_from[1]  = clock_q + 1;
    cbc_until[1] = clock_q + 3 * 1200;
    step_masters(3);

    // A limit at the last clocks of the blanking
    for (int offset_clocks = 36; offset_clocks < 44; offset_clocks++) begin
      k_cut(2, offset_clocks);
    end
    // A cut in the clock in which a scheduled turn-on leaves the queue holds through that pulse
    for (int i = 0; i < 2; i++) begin
      int distance;
      longint rise_clock;
      // Take the turn-on one period after the one on the bus, offsets and period being constant
      wait_hs_rise(3);
      distance   = 1200 - int'(16'(clock_q - (longint'(timing[3].next_rise) >> 4)));
      rise_clock = clock_q + distance;
      $display("  phase 3 cut in the clock before its turn-on at clock %0d", rise_clock);
      force_on_from[3]  = rise_clock - 60;
      force_on_until[3] = rise_clock + 5;
      cbc_from[3]       = rise_clock - 1;
      cbc_until[3]      = rise_clock;
      step(distance + 1);
      while (!timing[3].period_start) begin
        check(!hs[3], "phase 3 HS on while a hold set at its turn-on waits");
        step(1);
      end
      step_masters(1);
    end

    cuts = stat_pulses[1];
    check(cuts > 0, "no pulse under a held limit");
    step_masters(2);
  endtask

  // Raise the limit of one phase a number of clocks after its turn-on
  task automatic k_cut(int k, int clocks);
    wait_hs_rise(k);
    step(clocks - 1);
    cbc_from[k]  = clock_q + 1;
    cbc_until[k] = clock_q + 2;
    step(3);
  endtask

  // Force-on and force-off against the schedule
  task automatic test_force();
    cfg_dpwm_t c;
    int forced_rises;
    c = default_cfg();
    start_test("force_on_off", c);
    duty_target = 20000;
    step_masters(3);
    forced_rises = 0;

    // Force-on while the LS is on, through the dead time
    while (!(ls[0] && !hs[0])) step(1);
    step(50);
    force_on_from[0]  = clock_q + 1;
    force_on_until[0] = clock_q + 41;
    step(3);
    check(!ls[0], "phase 0 LS still on under force-on");
    step(10);
    check(hs[0], "phase 0 HS not on under force-on");
    step(40);

    // Force-off early in a scheduled pulse
    wait_hs_rise(1);
    force_off_from[1]  = clock_q + 1;
    force_off_until[1] = clock_q + 31;
    step(28);
    check(!hs[1], "phase 1 HS on under force-off");
    check(ls[1], "phase 1 LS off under force-off");
    step(12);

    // Force-on of a killed phase and of an inactive phase does nothing
    kill_from[2]  = clock_q + 1;
    kill_until[2] = clock_q + 400;
    active[3]     = 1'b0;
    step(2);
    force_on_from[2]  = clock_q + 1;
    force_on_until[2] = clock_q + 200;
    force_on_from[3]  = clock_q + 1;
    force_on_until[3] = clock_q + 200;
    repeat (200) begin
      step(1);
      check(!hs[2], "killed phase 2 HS on under force-on");
    end
    active[3] = 1'b1;
    rearm_after(300);

    // Force-on and force-off together, force-off wins
    force_on_from[4]   = clock_q + 1;
    force_on_until[4]  = clock_q + 100;
    force_off_from[4]  = clock_q + 1;
    force_off_until[4] = clock_q + 100;
    step(120);

    // Force-on of every phase held across boundaries
    for (int k = 0; k < Phases; k++) begin
      force_on_from[k]  = clock_q + 1;
      force_on_until[k] = clock_q + 1500;
    end
    step_masters(4);

    // Random short force pulses
    for (int i = 0; i < 40; i++) begin
      int k;
      k = $urandom_range(Phases - 1, 0);
      if ($urandom_range(1, 0) == 1) begin
        force_on_from[k]  = clock_q + 1;
        force_on_until[k] = clock_q + 1 + $urandom_range(80, 1);
      end else begin
        force_off_from[k]  = clock_q + 1;
        force_off_until[k] = clock_q + 1 + $urandom_range(80, 1);
      end
      step($urandom_range(400, 20));
    end
    step_masters(2);

    // A forced pulse cut by the limit stays off while the same force is held
    while (!hs[5]) step(1);
    while (hs[5]) step(1);
    step(40);
    force_on_from[5]  = clock_q + 1;
    force_on_until[5] = clock_q + 60;
    wait_hs_rise(5);
    step(25);
    cbc_from[5]  = clock_q + 1;
    cbc_until[5] = clock_q + 2;
    step(3);
    check(!hs[5], "phase 5 forced pulse not cut by the limit");
    while (clock_q < force_on_until[5] + 2) begin
      check(!hs[5], "phase 5 HS back on under the force held across its cut");
      step(1);
    end

    // A new force starts the next pulse after the minimum off-time, ahead of the schedule
    force_on_from[5]  = clock_q + 1;
    force_on_until[5] = clock_q + 30;
    step(28);
    check(hs[5], "phase 5 HS not on under a new force after its cut");
    step(4);

    // A force raised while the limit is high waits for the limit to fall
    while (!hs[4]) step(1);
    while (hs[4]) step(1);
    step(40);
    cbc_from[4]       = clock_q + 1;
    cbc_until[4]      = clock_q + 40;
    force_on_from[4]  = clock_q + 1;
    force_on_until[4] = clock_q + 60;
    repeat (38) begin
      step(1);
      check(!hs[4], "phase 4 HS forced on while its limit is high");
    end
    step(22);
    check(hs[4], "phase 4 HS not forced on after its limit fell");
    step_masters(2);
  endtask

  // Diode emulation at the zero-cross flag
  task automatic test_diode();
    cfg_dpwm_t c;
    c = default_cfg();
    start_test("diode_emulation", c);
    duty_target = 15000;
    step_masters(3);
    diode_mask = 6'b000111;

    // Zero-cross while the LS is on turns it off until the next HS turn-on
    for (int round = 0; round < 4; round++) begin
      while (!(ls[0] && !hs[0])) step(1);
      step(100);
      zero_cross_from[0]  = clock_q + 1;
      zero_cross_until[0] = clock_q + 3;
      step(4);
      check(!ls[0], "phase 0 LS on after zero-cross");
      while (!hs[0]) begin
        check(!ls[0], "phase 0 LS back on before the HS turn-on");
        step(1);
      end
    end

    // Zero-cross while the HS is on has no effect
    wait_hs_rise(1);
    zero_cross_from[1]  = clock_q + 1;
    zero_cross_until[1] = clock_q + 5;
    step_masters(1);

    // Diode emulation switched off while the hold is on lets the LS back
    while (!(ls[2] && !hs[2])) step(1);
    zero_cross_from[2]  = clock_q + 1;
    zero_cross_until[2] = clock_q + 2;
    step(20);
    diode_mask[2] = 1'b0;
    step(10);
    check(ls[2], "phase 2 LS not back on after diode emulation off");

    // Random zero-cross flags on every phase
    diode_mask = '1;
    for (int i = 0; i < 60; i++) begin
      int k;
      k = $urandom_range(Phases - 1, 0);
      zero_cross_from[k] = clock_q + 1;
      zero_cross_until[k] = clock_q + 1 + $urandom_range(5, 1);
      step($urandom_range(200, 10));
    end
    diode_mask = '0;
    step_masters(2);
  endtask

  // A zero duty for longer than the fine-time wrap, then a restart
  task automatic test_long_idle();
    cfg_dpwm_t c;
    longint delayed_before;
    c = default_cfg();
    start_test("long_idle", c);
    duty_target = 30000;
    step_masters(3);
    duty_target = 0;
    step_masters(45);
    delayed_before = model_total(2);
    duty_target = 30000;
    step_masters(4);
    check(model_total(2) == delayed_before, "model delayed a boundary after a long idle");
    for (int k = 0; k < Phases; k++) begin
      wait_period_start(k);
      check(hs[k], $sformatf("phase %0d not on at its trailing-edge boundary", k));
    end

    // Run on across the wrap of the clock counter and of the fine time
    step_masters(10);
    check(clock_q > 65536, "test did not reach the wrap of the clock counter");
  endtask

  // Put one result into the stream at a given clock, with the newest tag
  function automatic void inject_duty(longint at, int value);
    duty_event_t event_item;
    event_item.at    = at;
    event_item.value = value;
    event_item.tag   = (tag_counter + 255) % 256;
    duty_events.push_back(event_item);
  endfunction

  // Clocks at which new period parameters and duty limits take effect
  task automatic test_param_timing();
    cfg_dpwm_t c;
    longint update_clock;
    c        = default_cfg();
    c.min_on = '0;
    start_test("parameter_timing", c);
    duty_target = 0;
    step_masters(3);

    // Raise min_on for phase 0's next update point U, force-off in clock U + 1 must wait
    while (!timing[0].update) step(1);
    update_clock = clock_q + 1200;
    c.min_on = min_time_t'(1600);
    commit(c);
    while (clock_q < update_clock - 13) step(1);
    force_on_from[0]   = update_clock - 12;
    force_on_until[0]  = update_clock + 1;
    force_off_from[0]  = update_clock + 1;
    force_off_until[0] = update_clock + 2;
    step(13);
    check(timing[0].update, "update point of phase 0 not where it was predicted");
    $display("  on_min raised at the update point in clock %0d", clock_q);
    step(2);
    check(hs[0], "force-off in clock U + 1 used the old on_min");
    step_masters(1);

    // Lower min_on again, force-off in clock U itself still sees the old on_min
    while (!timing[0].update) step(1);
    update_clock = clock_q + 1200;
    c.min_on = '0;
    commit(c);
    while (clock_q < update_clock - 13) step(1);
    force_on_from[0]   = update_clock - 12;
    force_on_until[0]  = update_clock;
    force_off_from[0]  = update_clock;
    force_off_until[0] = update_clock + 1;
    step(13);
    check(timing[0].update, "update point of phase 0 not where it was predicted");
    step(1);
    check(hs[0], "force-off in clock U used the new on_min");
    step(1);
    check(!hs[0], "HS still on once the new on_min allowed the turn-off");
    step_masters(1);

    // A result in the clock before a commit of new duty limits is clamped with the new ones
    engine_on = 1'b0;
    step_masters(1);
    c.duty_max = duty_t'(20000);
    cfg_shadow = c;
    commit_request = 1'b1;
    while (m_master_count_q != m_period_q - 2) step(1);
    inject_duty(clock_q + 2, 40000);
    step(4);
    check(next_duty[0] == duty_t'(20000), $sformatf(
          "result before the commit clamped to %0d, expected 20000", next_duty[0]));

    // A result two clocks before a commit still sees the old limits
    c.duty_max = duty_t'(45875);
    cfg_shadow = c;
    commit_request = 1'b1;
    while (m_master_count_q != m_period_q - 3) step(1);
    inject_duty(clock_q + 2, 40000);
    step(4);
    check(next_duty[0] == duty_t'(20000), $sformatf(
          "result two clocks before the commit clamped to %0d, expected 20000", next_duty[0]));
    inject_duty(clock_q + 2, 40000);
    step(4);
    check(next_duty[0] == duty_t'(40000), $sformatf(
          "result after the commit clamped to %0d, expected 40000", next_duty[0]));
    engine_on = 1'b1;
    step_masters(2);
  endtask

  // Leading to trailing together with a lower LS dead time
  task automatic test_lowered_dead_time();
    cfg_dpwm_t c;
    c           = default_cfg();
    c.mode      = ModeLeading;
    c.dead_fall = dead_t'(255);
    start_test("lowered_dead_time", c);
    duty_target = 40000;
    step_masters(3);
    for (int k = 0; k < Phases; k++) stat_min_off[k] = -1;
    c.mode      = ModeTrailing;
    c.dead_fall = dead_t'(16);
    commit(c);
    step_masters(2);

    // The first trailing turn-on waits for the old LS turn-on, a dr and two clocks
    for (int k = 0; k < Phases; k++)
      check(stat_min_off[k] == 255 + 96 + 32, $sformatf(
            "phase %0d shortest off interval %0d, expected %0d", k, stat_min_off[k], 255 + 96 + 32
            ));
  endtask

  // Pulses that fall behind the boundaries until the queues are full
  task automatic test_queue_limit();
    cfg_dpwm_t c;
    c          = default_cfg();
    c.period   = period_t'(2047);
    c.min_on   = min_time_t'(4095);
    c.min_off  = min_time_t'(4095);
    c.duty_max = 16'hFFFF;
    start_test("queue_limit", c);
    duty_target = 65535;
    offset[0]   = offset_t'(40960);
    step_masters(3);

    // Drop from the longest to the shortest period and move phase 0 earlier every period
    c.period = period_t'(512);
    commit(c);
    for (int i = 0; i < 12; i++) begin
      offset[0] = offset[0] - offset_t'(2048);
      step_masters(1);
    end
    even_offsets(Phases);
    step_masters(4);
    check(model_total(4) > 0, "no period met full queues");
  endtask

  // Sum a model total over the phases for the changed boundaries
  function automatic longint changed_total();
    longint total;
    total = 0;
    for (int k = 0; k < Phases; k++) total += model_dpwm_changed_count(k);
    return total;
  endfunction

  // Apply one change, let it settle and close its volt-second window
  task automatic vs_step(string label, int duty_value);
    step_masters(5);
    vs_close(label, duty_value);
    vs_open();
    step_masters(1);
  endtask

  // Offset, period and left-out changes with the on-time scaled by the changed length
  task automatic test_volt_second(pwm_mode_e mode, string name);
    cfg_dpwm_t c;
    int duty_value;
    longint left_out_before;
    longint changed_before;
    c      = default_cfg();
    c.mode = mode;
    start_test(name, c);
    duty_value     = 24000;
    duty_target    = duty_value;
    latency_spread = 0;
    pulse_check_on = 1'b1;
    step_masters(4);
    vs_open();
    step_masters(1);

    // Steps of 1/64 period in both directions
    offset[1] = offset[1] + offset_t'(1024);
    vs_step("phase 1 later by 1/64", duty_value);
    offset[1] = offset[1] - offset_t'(1024);
    vs_step("phase 1 earlier by 1/64", duty_value);
    for (int k = 1; k < Phases; k++)
      offset[k] = (k % 2 == 1) ? offset[k] + offset_t'(1023) : offset[k] - offset_t'(1023);
    vs_step("five phases by 1023 of both signs", duty_value);
    even_offsets(Phases);
    vs_step("five phases back", duty_value);

    // Larger steps, and an earlier one that leaves a boundary out
    offset[2] = offset[2] + offset_t'(20000);
    vs_step("phase 2 later by 0.31", duty_value);
    offset[2] = offset[2] - offset_t'(20000);
    vs_step("phase 2 earlier by 0.31", duty_value);
    left_out_before = model_total(3);
    offset[4] = offset_t'(40000);
    vs_step("phase 4 to 0.61", duty_value);
    offset[4] = offset_t'(3000);
    vs_step("phase 4 to 0.05, left out", duty_value);
    check(model_total(3) > left_out_before, "the earlier step left no boundary out");
    even_offsets(Phases);
    vs_step("phase 4 back", duty_value);

    // Period setting changes
    c.period = period_t'(1100);
    commit(c);
    vs_step("period 1200 to 1100", duty_value);
    c.period = period_t'(1200);
    commit(c);
    vs_step("period 1100 to 1200", duty_value);
    check(changed_total() > 0, "no changed boundary");

    // With dither the pulses are checked against the model alone
    changed_before = changed_total();
    c.dither_en = 1'b1;
    c.dither_amp = 6'd48;
    c.dither_step = 6'd16;
    commit(c);
    step_masters(4);
    for (int i = 0; i < 6; i++) begin
      int k;
      k = 1 + i % (Phases - 1);
      offset[k] = (i % 2 == 0) ? offset[k] + offset_t'(1024) : offset[k] - offset_t'(1024);
      step_masters(3);
    end
    offset[3] = offset_t'(45000);
    step_masters(3);
    offset[3] = offset_t'(2000);
    step_masters(3);
    even_offsets(Phases);
    step_masters(3);
    check(changed_total() > changed_before + 6, "dither segment changed too few boundaries");
    check(pulse_checked > 100, $sformatf("only %0d pulses checked", pulse_checked));
    if (pulse_error_max > pulse_error_max_all) pulse_error_max_all = pulse_error_max;
    $display("  %0d pulses against the model, largest on-time error %0d fine steps, changed %0d",
             pulse_checked, pulse_error_max, changed_total());
  endtask

  // ---------------------------------------------------------------------------
  // Random sequences
  // ---------------------------------------------------------------------------

  // Draw a configuration inside the field ranges
  function automatic cfg_dpwm_t random_cfg();
    cfg_dpwm_t c;
    c             = default_cfg();
    c.period      = period_t'($urandom_range(1600, 800));
    c.dither_en   = 1'($urandom_range(1, 0));
    c.dither_amp  = 6'($urandom_range(63, 0));
    c.dither_step = 6'($urandom_range(40, 0));
    c.mode        = pwm_mode_e'($urandom_range(3, 0));
    c.phase_en    = ($urandom_range(3, 0) == 0) ? phase_mask_t'($urandom_range(63, 1)) : '1;
    c.dead_rise   = dead_t'($urandom_range(255, 0));
    c.dead_fall   = dead_t'($urandom_range(255, 0));
    c.min_on      = min_time_t'($urandom_range(1200, 0));
    c.min_off     = min_time_t'($urandom_range(1500, 0));
    c.duty_min    = duty_t'($urandom_range(3000, 0));
    c.duty_max    = duty_t'($urandom_range(65535, 30000));
    c.update_lead = 8'($urandom_range(100, 0));
    c.leb         = min_time_t'($urandom_range(1500, 0));
    c.trim_limit  = 15'($urandom_range(5000, 0));
    return c;
  endfunction

  // Number of changes in a random test (+changes=)
  int random_changes;

  // Random changes of every kind, with resets in mid-operation
  task automatic test_random(int seed);
    cfg_dpwm_t c;
    int resets_left;
    int k;
    longint stop;
    process::self().srandom(seed);
    c = random_cfg();
    start_test($sformatf("random_seed_%0d", seed), c);
    engine_seed   = seed;
    engine_reseed = 1'b1;
    duty_target   = $urandom_range(50000, 2000);
    duty_jitter   = $urandom_range(2000, 0);
    resets_left   = 2;
    for (int i = 0; i < random_changes; i++) begin
      if (i % 100 == 0) $display("  change %0d at clock %0d, %0d errors", i, clock_q, error_count);
      step($urandom_range(400, 10));
      k = $urandom_range(Phases - 1, 0);
      case ($urandom_range(
          15, 0
      ))
        0: duty_target = ($urandom_range(5, 0) == 0) ? 0 : $urandom_range(65535, 0);
        1: for (int j = 0; j < Phases; j++) trim[j] = trim_t'($urandom_range(12000, 0) - 6000);
        2: offset[k] = offset_t'($urandom_range(65535, 0));
        3: offset[k] = offset[k] + offset_t'($urandom_range(2048, 0) - 1024);
        4: active[k] = ~active[k];
        5: commit(random_cfg());
        6: begin
          stop = clock_q + 1 + $urandom_range(300, 1);
          for (int j = 0; j < Phases; j++) begin
            if (j == k || $urandom_range(3, 0) == 0) begin
              kill_from[j]  = clock_q + 1;
              kill_until[j] = stop;
            end
          end
          rearm_from  = stop + $urandom_range(200, 0);
          rearm_until = rearm_from + $urandom_range(3, 1);
        end
        7: begin
          cbc_from[k]  = clock_q + 1;
          cbc_until[k] = clock_q + 1 + $urandom_range(8, 1);
        end
        8: begin
          force_on_from[k]  = clock_q + 1;
          force_on_until[k] = clock_q + 1 + $urandom_range(120, 1);
        end
        9: begin
          force_off_from[k]  = clock_q + 1;
          force_off_until[k] = clock_q + 1 + $urandom_range(120, 1);
        end
        10: diode_mask[k] = ~diode_mask[k];
        11: begin
          zero_cross_from[k]  = clock_q + 1;
          zero_cross_until[k] = clock_q + 1 + $urandom_range(4, 1);
        end
        12: begin
          drop_from  = clock_q + $urandom_range(50, 0);
          drop_until = drop_from + $urandom_range(400, 1);
        end
        13: extra_latency = ($urandom_range(1, 0) == 1) ? $urandom_range(60, 0) : 0;
        14: begin
          if (resets_left > 0) begin
            resets_left--;
            // Reset, with a result or a kill in the first clock after it
            $display("  reset at clock %0d", clock_q);
            if ($urandom_range(1, 0) == 1) first_clock_duty = $urandom_range(65535, 0);
            else first_clock_kill = phase_mask_t'($urandom_range(63, 0));
            pulse_reset($urandom_range(8, 1), $urandom_range(2000, 1));
            clear_gate_requests();
          end
        end
        default: duty_jitter = $urandom_range(4000, 0);
      endcase
    end
    extra_latency = 0;
    step_masters(2);
    check(dut_missed_total == model_missed_total, $sformatf(
          "missed updates: unit %0d, model %0d", dut_missed_total, model_missed_total));
  endtask

  // ---------------------------------------------------------------------------
  // Test list
  // ---------------------------------------------------------------------------

  localparam int TestClockLimit = 400000;

  // Run one test under a clock limit
  task automatic run_test(string name, int seed = 0);
    if (!selected(name)) return;
    fork
      begin
        case (name)
          "trailing": test_mode(ModeTrailing, name);
          "leading": test_mode(ModeLeading, name);
          "dual": test_mode(ModeDual, name);
          "dither": test_dither();
          "offset_change": test_offset();
          "period_change": test_period();
          "mask_change": test_mask();
          "min_on_boundary_delay": test_min_on();
          "missed_update": test_missed();
          "kill_release": test_kill_release();
          "kill_fine_freeze": test_kill_freeze();
          "truncation": test_truncation();
          "force_on_off": test_force();
          "diode_emulation": test_diode();
          "long_idle": test_long_idle();
          "parameter_timing": test_param_timing();
          "lowered_dead_time": test_lowered_dead_time();
          "queue_limit": test_queue_limit();
          "volt_second_trailing": test_volt_second(ModeTrailing, name);
          "volt_second_leading": test_volt_second(ModeLeading, name);
          "volt_second_dual": test_volt_second(ModeDual, name);
          default: test_random(seed);
        endcase
      end
      begin
        repeat (TestClockLimit) @(posedge clk);
        check(1'b0, $sformatf("test stopped after %0d clocks", TestClockLimit));
      end
    join_any
    disable fork;
    finish_test();
  endtask

  initial begin
    automatic int seeds[$] = '{1, 7, 42, 1234, 99991, 5, 31337, 271828};
    automatic int extra_seed;
    automatic
    string
    names[$] = '{
        "trailing",
        "leading",
        "dual",
        "dither",
        "offset_change",
        "period_change",
        "mask_change",
        "min_on_boundary_delay",
        "missed_update",
        "kill_release",
        "kill_fine_freeze",
        "truncation",
        "force_on_off",
        "diode_emulation",
        "long_idle",
        "parameter_timing",
        "lowered_dead_time",
        "queue_limit",
        "volt_second_trailing",
        "volt_second_leading",
        "volt_second_dual"
    };
    automatic int directed = names.size();
    rst_n               = 1'b0;
    cfg                 = default_cfg();
    cfg_shadow          = cfg;
    commit_request      = 1'b0;
    active              = '1;
    engine_on           = 1'b0;
    engine_reseed       = 1'b0;
    first_clock_duty    = -1;
    first_clock_kill    = '0;
    engine_seed         = 1;
    duty_target         = 0;
    duty_jitter         = 0;
    latency_spread      = 0;
    extra_latency       = 0;
    drop_from           = 0;
    drop_until          = 0;
    tests_passed        = 0;
    tests_failed        = 0;
    kill_gate_max_all   = -1;
    pulse_error_max_all = -1;
    vs_error_max_all    = 0.0;
    for (int k = 0; k < Phases; k++) begin
      trim[k]   = '0;
      offset[k] = '0;
    end
    clear_gate_requests();
    if (!$value$plusargs("test=%s", test_filter)) test_filter = "";
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("changes=%d", random_changes)) random_changes = 400;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = -2;

    // Run the list from one call site, because every task call is expanded in place
    if ($value$plusargs("seed=%d", extra_seed)) begin
      seeds = '{extra_seed};
      test_filter = "";
      names.delete();
      directed = 0;
    end
    foreach (seeds[i]) names.push_back($sformatf("random_seed_%0d", seeds[i]));
    foreach (names[i]) run_test(names[i], i < directed ? 0 : seeds[i-directed]);

    if (kill_gate_max_all >= 0)
      $display(
          "kill-to-gate, from the start of the clock in which kill is seen: at most %0d fine steps",
          kill_gate_max_all
      );
    if (pulse_error_max_all >= 0) begin
      $display("volt-second changes: largest on-time error against the model %0d fine steps",
               pulse_error_max_all);
      $display("volt-second changes: largest window error %.2f fine steps", vs_error_max_all);
    end
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
