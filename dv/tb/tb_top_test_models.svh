// Testbench model checks against the plant, with the open-loop stand-in

// CRC of the reset set, as zlib computes it over the same bytes
localparam logic [31:0] ResetSetCrc = 32'h37A7_56AD;

// Configuration words at their reset values
function automatic void reset_words(output logic [31:0] words[NumConfigWords]);
  foreach (config_words[i]) words[i] = config_words[i].reset;
endfunction

task automatic test_models();
  logic [31:0] words[NumConfigWords];

  // Testbench CRC against zlib
  case_begin("models_crc");
  reset_words(words);
  check_eq(config_crc(words), ResetSetCrc, "CRC of the reset set");
  case_end();

`ifdef TB_STANDIN
  run_case("models_edges");
  run_case("models_adc");
  run_case("models_comparators");
`else
  case_begin("models_standin");
  error("the converter model checks need the stand-in build (TB_STANDIN)");
  case_end();
`endif
endtask

`ifdef TB_STANDIN
`TB_CASE_PROCESS(models_edges)
`TB_CASE_PROCESS(models_adc)
`TB_CASE_PROCESS(models_comparators)

// Edge cells rebuild every scheduled edge at its fine time
task automatic models_edges();
  longint seen[$];
  longint offset;
  case_begin("models_edges");
  reset_dut();
  u_gates.clear_history();
  u_gates.check_dead = 1'b1;
  u_gates.dead_rise = u_dut.dead_rise;
  u_gates.dead_fall = u_dut.dead_fall;
  u_gates.check_min_on = 1'b1;
  u_gates.min_on = u_dut.on_fine;
  u_gates.min_off = 16 * u_dut.period - u_dut.on_fine;
  u_gates.log_edges = 1'b1;
  u_gates.edge_log.delete();
  u_dut.log_transitions = 1'b1;
  u_dut.running = 1'b1;
  offset = FineSteps * (cycle - u_dut.now);
  clocks(20 * 1200);
  u_dut.log_transitions = 1'b0;
  u_gates.log_edges = 1'b0;
  clocks(4);
  foreach (u_gates.edge_log[i])
    seen.push_back(
        u_gates.edge_log[i].at * 32 + longint'(4 * u_gates.edge_log[i].phase)
                   + longint'(2 * u_gates.edge_log[i].high_side) + longint'(u_gates.edge_log[i].level));
  seen.sort();
  u_dut.transitions.sort();
  foreach (u_dut.transitions[i]) u_dut.transitions[i] += offset * 32;
  check_eq(seen.size(), u_dut.transitions.size(), "edges rebuilt");
  check(seen.size() >= 18 * 6 * 4, $sformatf("only %0d edges in 20 periods", seen.size()));
  for (int i = 0; i < seen.size() && i < u_dut.transitions.size(); i++)
    check(seen[i] == u_dut.transitions[i], $sformatf(
          "edge %0d rebuilt at fine time %0d, scheduled %0d",
          i,
          seen[i] >>> 5,
          u_dut.transitions[i] >>> 5
          ));
  check_eq(u_gates.fine_errors, 0, "fine-code rule violations");
  check_eq(u_gates.overlaps, 0, "overlaps");
  check_eq(u_gates.dead_errors, 0, "dead-time violations");
  check_eq(u_gates.pulse_errors, 0, "minimum on-time and off-time violations");
  case_end();
endtask

// Converters return the plant value of the request clock after the set latency
typedef struct {
  longint at;
  int     code;
} expect_t;

task automatic models_adc();
  expect_t vout_expect   [$];
  expect_t aux_expect    [$];
  expect_t iph_expect    [$];
  longint  vout_seen = 0;
  longint  iph_seen = 0;
  longint  aux_seen = 0;
  int      latency = 23;

  case_begin("models_adc");
  u_vout_adc.latency = latency;
  u_aux_adc.latency = latency;
  u_vout_adc.noise_lsb = 0.0;
  u_aux_adc.noise_lsb = 0.0;
  u_vout_adc.clear();
  u_aux_adc.clear();
  iph_adc_setup(latency, 0.0);
  fork
    forever begin
      @(posedge clk);
      if (vout_req) vout_expect.push_back('{cycle, quantize(vout_level, 0, 4095)});
      if (aux_req) aux_expect.push_back('{cycle, quantize(aux_level, 0, 4095)});
      if (iph_req[2]) iph_expect.push_back('{cycle, quantize(iph_level[2], 0, 1023)});
      if (vout_valid) begin
        expect_t expected;
        expected = vout_expect.pop_front();
        check_eq(cycle - expected.at, latency, "Vout latency");
        check_eq(vout_data, expected.code, "Vout code");
        vout_seen++;
      end
      if (aux_valid) begin
        expect_t expected;
        expected = aux_expect.pop_front();
        check_eq(cycle - expected.at, latency, "auxiliary latency");
        check_eq(aux_data, expected.code, "auxiliary code");
        aux_seen++;
      end
      if (iph_valid[2]) begin
        expect_t expected;
        expected = iph_expect.pop_front();
        check_eq(cycle - expected.at, latency, "current latency");
        check_eq(iph_data[2], expected.code, "current code");
        iph_seen++;
      end
    end
    clocks(10 * 1200);
  join_any
  disable fork;
  check(vout_seen >= 10 * 12 - 1, $sformatf("%0d Vout samples in 10 periods", vout_seen));
  check(iph_seen >= 10 * 24 - 1, $sformatf("%0d current samples in 10 periods", iph_seen));
  check(aux_seen >= 19, $sformatf("%0d auxiliary samples in 10 periods", aux_seen));
  check(vout_volts > 1.0, $sformatf("plant Vout %.3f V in open loop", vout_volts));
  check_eq(u_vout_adc.spacing_errors, 0, "Vout spacing errors");
  case_end();

  // Late, dropped and too close conversions
  case_begin("models_adc_faults");
  u_vout_adc.clear();
  u_vout_adc.inject_late(1, 30);
  clocks(400);
  check_eq(u_vout_adc.late, 1, "late conversions");
  u_vout_adc.inject_drop(2);
  clocks(400);
  check_eq(u_vout_adc.dropped, 2, "dropped conversions");
  check_eq(u_vout_adc.requests - u_vout_adc.returned, 2 + (vout_req ? 1 : 0),
           "returned conversions");
  u_vout_adc.spacing_fatal = 1'b0;
  u_dut.extra_vout_at = int'(cycle) + 1200 - (int'(cycle) % 1200) + 80;
  clocks(1400);
  check_eq(u_vout_adc.spacing_errors, 2, "request spacing violations flagged");
  u_vout_adc.spacing_fatal = 1'b1;
  u_dut.extra_vout_at = -1;
  case_end();
endtask

// Comparators follow the plant against their thresholds, from a cold start that rings
task automatic models_comparators();
  longint ovp_high = 0;
  longint ocp_high = 0;
  longint zcd_high = 0;
  longint clocks_seen = 0;
  case_begin("models_comparators");
  void'(tb_plant_start(48.0, 0.0, 0.0, 7));
  repeat (100 * 480) begin
    @(posedge clk);
    #1;
    clocks_seen++;
    check(ovp_cmp == (vout_volts > u_comparators.vout_volts_per_code * real'(ovp_thr)),
          "overvoltage comparator");
    if (ovp_cmp) ovp_high++;
    for (int k = 0; k < 6; k++) begin
      check(
          ocp_cmp[k] == (iph_amps[k] > u_comparators.ocp_amps_zero
                           + u_comparators.ocp_amps_per_code * real'(ocp_thr)),
          "overcurrent comparator");
      check(zcd_cmp[k] == (iph_amps[k] < 0.0), "zero-cross comparator");
      if (ocp_cmp[k]) ocp_high++;
      if (zcd_cmp[k]) zcd_high++;
    end
  end
  $display(
      "  %0d clocks: overvoltage high in %0d, overcurrent in %0d, zero cross in %0d phase clocks",
      clocks_seen, ovp_high, ocp_high, zcd_high);
  check(ovp_high > 0 && ovp_high < clocks_seen, "overvoltage comparator never changed");
  check(ocp_high > 0 && zcd_high > 0, "overcurrent or zero-cross comparator never set");
  case_end();
endtask
`endif
