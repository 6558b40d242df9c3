// Sampling observer: tags, due tag, taint and the clean Vout stream against the model

module tb_top_obs_sample
  import qd_pkg::*;
  import tb_top_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input cfg_sample_t         cfg_sample_i,
    input cfg_dpwm_t           cfg_dpwm_i,
    input timebase_t           timebase_i,
    input phase_timing_t [5:0] timing_i,
    input phase_mask_t         active_i,
    input duty_word_t          duty_i,
    input logic                duty_preload_i,
    input ref_t                vref_i,
    input logic                vout_req_o,
    input vout_code_t          vout_data_i,
    input logic                vout_valid_i,
    input logic                inv_strobe_i,
    input vout_sample_t        vout_sample_o,
    input vout_sample_t        vout_raw_o,
    input adc_fault_t          adc_fault_o,
    input due_tag_t            due_tag_o
);
  `include "qd_model_dpi.svh"

  localparam int Instance = 0;
  localparam int OwnDelay = 4;
  localparam int NumSources = 12;

  typedef struct {
    longint requested;
    tag_t   tag;
    bit     own;
    bit     received;
    longint valid_at;
    int     code;
    bit     decided;
  } request_t;

  typedef struct {
    longint at;
    tag_t   tag;
    int     result;
    bit     stuck;
  } output_t;

  typedef struct {
    longint at;
    tag_t   tag;
  } due_t;

  request_t        requests        [         $];
  output_t         outputs         [         $];
  due_t            dues            [         $];
  tag_t            tag_next;
  bit              in_reset = 1'b1;
  bit              raw_expected;
  int              band_vref = 0;
  int              band_margin = 0;

  // Own-edge windows: bus and recent edge of each source, and own(t) four clocks ahead
  logic     [19:0] bus_q           [NumSources];
  bit              bus_valid_q     [NumSources];
  logic     [19:0] recent          [NumSources];
  bit              recent_valid    [NumSources];
  longint          recent_since    [NumSources];
  bit              own_ahead       [longint];

  // Inverter strobe pin history and detected edges
  logic     [ 3:0] pin_q;
  longint          inverter_edges  [         $];

  // Master periods for dropped grid points
  longint          master_start;
  int              master_period;
  bit              point_zero_seen;

  // Dead time in use, at least 16 fine steps whatever is programmed
  function automatic int dead_in_use(int programmed);
    return (programmed < 16) ? 16 : programmed;
  endfunction

  // Whether clock t lies in the window of an edge at fine time e
  function automatic bit in_window(bit rise, logic [19:0] edge_at, logic [15:0] t);
    logic signed [19:0] d;
    int ahead;
    int behind;
    ahead  = 16 * int'(cfg_sample_i.own_before);
    behind = 16 * int'(cfg_sample_i.own_after);
    d      = signed'({t, 4'h0} - edge_at);
    if (rise)
      return int'(d) >= -(ahead + dead_in_use(int'(cfg_dpwm_i.dead_rise))) && int'(d) <= behind;
    return int'(d) >= -ahead && int'(d) <= behind + dead_in_use(int'(cfg_dpwm_i.dead_fall));
  endfunction

  // Update the recent edges from this clock's bus and compute own() four clocks ahead
  function automatic void own_clock();
    logic [15:0] ahead;
    bit          own;
    ahead = timebase_i.now + 16'(OwnDelay);
    own   = 1'b0;
    for (int s = 0; s < NumSources; s++) begin
      int          k;
      bit          rise;
      bit          valid;
      logic [19:0] value;
      k     = s / 2;
      rise  = (s % 2) == 0;
      valid = rise ? timing_i[k].next_rise_valid : timing_i[k].next_fall_valid;
      value = rise ? timing_i[k].next_rise : timing_i[k].next_fall;
      if (bus_valid_q[s] && (!valid || value != bus_q[s])) begin
        recent[s]       = bus_q[s];
        recent_valid[s] = 1'b1;
        recent_since[s] = cycle;
      end
      if (recent_valid[s] && cycle - recent_since[s] > 4000) recent_valid[s] = 1'b0;
      if (valid && in_window(rise, value, ahead)) own = 1'b1;
      if (recent_valid[s] && in_window(rise, recent[s], ahead)) own = 1'b1;
      bus_q[s]       = value;
      bus_valid_q[s] = valid;
    end
    own_ahead[cycle+OwnDelay] = own;
    if (own_ahead.exists(cycle - 64)) own_ahead.delete(cycle - 64);
  endfunction

  // Whether an inverter edge taints a request at r whose valid came in clock v
  function automatic bit inverter_taint(longint r, longint v);
    longint low;
    longint high;
    low  = r - longint'(cfg_sample_i.inv_after);
    high = r + longint'(cfg_sample_i.inv_late);
    if (v < high) high = v;
    foreach (inverter_edges[i])
    if (inverter_edges[i] >= low && inverter_edges[i] <= high) return 1'b1;
    return 1'b0;
  endfunction

  // Decide one sample with the model and predict its outputs
  function automatic void decide(int index);
    output_t  expected;
    bit       tainted;
    int       active_count;
    request_t request;
    request = requests[index];
    tainted = request.own || inverter_taint(request.requested, request.valid_at);
    active_count = $countones(active_i);
    qd_dpi_sample_band(Instance, band_vref, band_margin);
    expected.at = request.valid_at + longint'(SampleLatency);
    expected.tag = request.tag;
    expected.result = qd_dpi_sample_vout(Instance, int'(request.received), request.code,
                                         int'(tainted), active_count);
    // The raw stream carries every received untainted code in clock 1
    if (request.received && !tainted) begin
      raw_expected = 1'b1;
      if (sample_check && vout_raw_o.valid !== 1'b1 || vout_raw_o.code !== vout_code_t'(request.code) ||
          vout_raw_o.substituted !== 1'b0 || vout_raw_o.missing !== 1'b0) begin
        sample_errors++;
        error($sformatf(
              "raw Vout in clock %0d: valid %b code %0d, expected code %0d",
              cycle,
              vout_raw_o.valid,
              vout_raw_o.code,
              request.code
              ));
      end
    end
    expected.stuck = qd_dpi_sample_vout_stuck(Instance) != 0;
    outputs.push_back(expected);
    requests[index].decided = 1'b1;
    sample_decided++;
    if (tainted) sample_tainted++;
    if (!request.received) sample_missing++;
    if (vout_received_log && request.received)
      vout_received.push_back('{request.valid_at, request.code, tainted});
  endfunction

  // Compare the clean stream of this clock
  function automatic void compare();
    bit           want_sample;
    output_t      expected;
    vout_sample_t seen;
    want_sample = outputs.size() > 0 && outputs[0].at == cycle;
    seen = vout_sample_o;
    if (!want_sample) begin
      if (seen.valid === 1'b1) begin
        sample_errors++;
        error($sformatf("unexpected clean Vout sample in clock %0d", cycle));
      end
      return;
    end
    expected = outputs.pop_front();
    sample_compared++;
    sample_last_code = int'(seen.code);
    if (seen.valid !== 1'b1 || seen.code !== vout_code_t'(expected.result[11:0]) ||
        seen.tag !== expected.tag || seen.substituted !== expected.result[12] ||
        seen.missing !== expected.result[13] || adc_fault_o.vout_stuck !== expected.stuck) begin
      sample_errors++;
      error($sformatf(
            "clean Vout in clock %0d: valid %b code %0d tag %0d sub %b miss %b stuck %b, model code %0d tag %0d sub %b miss %b stuck %b",
            cycle,
            seen.valid,
            seen.code,
            seen.tag,
            seen.substituted,
            seen.missing,
            adc_fault_o.vout_stuck,
            expected.result[11:0],
            expected.tag,
            expected.result[12],
            expected.result[13],
            expected.stuck
            ));
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      in_reset = 1'b1;
    end else begin
      if (in_reset) begin
        in_reset = 1'b0;
        qd_dpi_sample_reset(Instance);
        requests.delete();
        outputs.delete();
        dues.delete();
        inverter_edges.delete();
        own_ahead.delete();
        tag_next = '0;
        pin_q = '0;
        master_start = -1;
        point_zero_seen = 1'b0;
        for (int s = 0; s < NumSources; s++) begin
          bus_valid_q[s]  = 1'b0;
          recent_valid[s] = 1'b0;
        end
      end
      qd_dpi_sample_config(Instance, int'(cfg_sample_i.slew_limit), int'(cfg_sample_i.escape_run),
                           int'(cfg_sample_i.taint_warn_run), int'(cfg_sample_i.rail_run),
                           int'(cfg_sample_i.vout_stuck_span), int'(cfg_sample_i.vout_stuck_run));
      if (sample_check) compare();

      // Inverter strobe edges detected from the pin history
      pin_q = {pin_q[2:0], inv_strobe_i};
      if (pin_q[3] == 1'b0 && pin_q[2] == 1'b1) inverter_edges.push_back(cycle);
      while (inverter_edges.size() > 0 && inverter_edges[0] < cycle - 400)
      void'(inverter_edges.pop_front());

      // Decide the samples whose clock 1 is this clock
      raw_expected = 1'b0;
      foreach (requests[i])
      if (!requests[i].decided && requests[i].valid_at + 1 == cycle) decide(i);
      if (sample_check && !raw_expected && vout_raw_o.valid === 1'b1) begin
        sample_errors++;
        error($sformatf("unexpected raw Vout in clock %0d", cycle));
      end

      // Feed the duty words and the stuck band after the decision of this clock
      if (duty_i.valid) qd_dpi_sample_duty(Instance, int'(duty_i.duty), int'(duty_preload_i));
      band_vref   = int'(vref_i);
      band_margin = int'(cfg_sample_i.vout_margin);

      // Valids and missing conversions
      foreach (requests[i]) begin
        if (!requests[i].received && requests[i].valid_at < 0) begin
          if (vout_valid_i && cycle > requests[i].requested && cycle <= requests[i].requested + 40) begin
            requests[i].received = 1'b1;
            requests[i].valid_at = cycle;
            requests[i].code = int'(vout_data_i);
            break;
          end else if (cycle == requests[i].requested + 41) begin
            requests[i].valid_at = cycle;
          end
        end
      end
      while (requests.size() > 0 && requests[0].decided) void'(requests.pop_front());

      // Due tags
      if (dues.size() > 0 && dues[0].at == cycle) begin
        due_t due;
        due = dues.pop_front();
        if (sample_check && (due_tag_o.valid !== 1'b1 || due_tag_o.tag !== due.tag)) begin
          sample_errors++;
          error($sformatf(
                "due tag in clock %0d: valid %b tag %0d, expected tag %0d",
                cycle,
                due_tag_o.valid,
                due_tag_o.tag,
                due.tag
                ));
        end
      end

      // Grid point zero of each master period, for dropped points
      if (timebase_i.master_start) begin
        master_start = cycle;
        master_period = int'(timebase_i.period);
        point_zero_seen = 1'b0;
      end

      // New requests take the tag counter and the own-edge decision of their clock
      if (vout_req_o) begin
        request_t request;
        if (master_start >= 0 && cycle - master_start >= longint'(master_period / 12)
            && !point_zero_seen) begin
          qd_dpi_sample_dropped(Instance);
          sample_drops++;
        end
        point_zero_seen = 1'b1;
        request.requested = cycle;
        request.tag = tag_next;
        request.own = own_ahead.exists(cycle) ? own_ahead[cycle] : 1'b0;
        request.received = 1'b0;
        request.valid_at = -1;
        request.code = 0;
        request.decided = 1'b0;
        requests.push_back(request);
        dues.push_back('{cycle + longint'(AdcLatencyMax + 1 + MainPathLatency + 1), tag_next});
        tag_next++;
        sample_requests++;
      end
      own_clock();
    end
  end

  initial sample_observers++;

endmodule
