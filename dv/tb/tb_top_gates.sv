// Gate edge cells and plant link

module tb_top_gates (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  longint            cycle_i,
    input  logic   [5:0]      hs_i,
    input  logic   [5:0]      ls_i,
    input  logic   [5:0][3:0] hs_fine_i,
    input  logic   [5:0][3:0] ls_fine_i,
    input  logic   [5:0]      drv_en_i,
    output real               vout_o,
    output real               vin_o,
    output real               temp_o,
    output real               iph_o    [6],
    output logic              strobe_o
);
  import tb_top_pkg::*;

  // Plant step over one clock, each changing gate switching at its fine code
  import "DPI-C" function void tb_plant_step(
    input int hs,
    input int ls,
    input int hs_fine,
    input int ls_fine,
    output real vout,
    output real vin,
    output real temp,
    output real iph[6],
    output int strobe
  );

  localparam int NumPhases = 6;
  localparam longint Never = -(longint'(1) << 40);

  // Invariant settings, all in fine steps
  bit           check_dead = 1'b0;
  int           dead_rise = 0;
  int           dead_fall = 0;
  bit           check_min_on = 1'b0;
  int           min_on = 0;
  int           min_off = 0;

  // Previous clock and its fine codes
  logic   [5:0] hs_q;
  logic   [5:0] ls_q;
  logic         rst_q = 1'b0;
  bit           rules_now = 1'b0;
  int           hs_fine_q           [6];
  int           ls_fine_q           [6];

  // Fine-resolved edge history per gate
  longint       hs_rise             [6];
  longint       hs_fall             [6];
  longint       ls_rise             [6];
  longint       ls_fall             [6];
  longint       overlaps = 0;
  longint       dead_errors = 0;
  longint       pulse_errors = 0;
  longint       fine_errors = 0;
  longint       on_sum = 0;
  longint       on_count = 0;

  // High-side pulses per phase while pulse_log is set: end in fine steps and width
  bit           pulse_log = 1'b0;
  longint       pulse_end           [6] [$];
  longint       pulse_width         [6] [$];

  // Edge log for the model tests
  typedef struct {
    int     phase;
    bit     high_side;
    bit     level;
    longint at;
  } edge_t;
  bit    log_edges = 1'b0;
  edge_t edge_log         [$];

  // Log one edge
  function automatic void log_edge(int k, bit high_side, bit level, longint at);
    edge_t entry;
    if (!log_edges) return;
    entry.phase = k;
    entry.high_side = high_side;
    entry.level = level;
    entry.at = at;
    edge_log.push_back(entry);
  endfunction

  // Record a fine-code rule violation
  function automatic void fine_error(string text);
    fine_errors++;
    error(text);
  endfunction

  // Check one high-side edge at fine time
  function automatic void hs_edge(int k, bit level, longint at);
    log_edge(k, 1'b1, level, at);
    if (level) begin
      if (ls_rise[k] > ls_fall[k] || ls_fall[k] > at) begin
        overlaps++;
        error($sformatf(
              "phase %0d high side rises at %0d.%0d while the low side is on",
              k,
              at / FineSteps,
              at % FineSteps
              ));
      end else if (rules_now && check_dead && at - ls_fall[k] < longint'(dead_rise)) begin
        dead_errors++;
        error($sformatf(
              "phase %0d rising dead time %0d fine steps, programmed %0d",
              k,
              at - ls_fall[k],
              dead_rise
              ));
      end
      if (rules_now && check_min_on && hs_fall[k] != Never && at - hs_fall[k] < longint'(min_off)) begin
        pulse_errors++;
        error($sformatf(
              "phase %0d off interval %0d fine steps, minimum %0d", k, at - hs_fall[k], min_off));
      end
      hs_rise[k] = at;
    end else begin
      if (rules_now && check_min_on && hs_rise[k] != Never && at - hs_rise[k] < longint'(min_on) &&
          kill_seen_at[k] != cycle_i - 1) begin
        pulse_errors++;
        error($sformatf(
              "phase %0d high-side pulse %0d fine steps from %0d.%0d, minimum %0d",
              k,
              at - hs_rise[k],
              hs_rise[k] / FineSteps,
              hs_rise[k] % FineSteps,
              min_on
              ));
      end
      if (hs_rise[k] != Never) begin
        on_sum += at - hs_rise[k];
        on_count++;
        if (pulse_log) begin
          pulse_end[k].push_back(at);
          pulse_width[k].push_back(at - hs_rise[k]);
        end
      end
      hs_fall[k] = at;
    end
  endfunction

  // Check one low-side edge at fine time
  function automatic void ls_edge(int k, bit level, longint at);
    log_edge(k, 1'b0, level, at);
    if (level) begin
      if (hs_rise[k] > hs_fall[k] || hs_fall[k] > at) begin
        overlaps++;
        error($sformatf(
              "phase %0d low side rises at %0d.%0d while the high side is on",
              k,
              at / FineSteps,
              at % FineSteps
              ));
      end else if (rules_now && check_dead && at - hs_fall[k] < longint'(dead_fall)) begin
        dead_errors++;
        error($sformatf(
              "phase %0d falling dead time %0d fine steps, programmed %0d",
              k,
              at - hs_fall[k],
              dead_fall
              ));
      end
      ls_rise[k] = at;
    end else begin
      ls_fall[k] = at;
    end
  endfunction

  // Clear the edge history, as after a reset
  function automatic void clear_history();
    for (int k = 0; k < NumPhases; k++) begin
      hs_rise[k]   = Never;
      hs_fall[k]   = Never + 1;
      ls_rise[k]   = Never;
      ls_fall[k]   = Never + 1;
      hs_fine_q[k] = 0;
      ls_fine_q[k] = 0;
    end
    hs_q = '0;
    ls_q = '0;
  endfunction

  // Place the edges of the clock that follows the last rising edge and step the plant.
  // The ports seen here were launched at rising edge cycle_i, so an edge lands at
  // fine time 16 cycle_i + code.
  always @(negedge clk_i) begin
    int         hs_fine  [6];
    int         ls_fine  [6];
    logic [5:0] hs_now;
    logic [5:0] ls_now;
    bit         rules_on;
    int         strobe;
    if ($isunknown({hs_i, ls_i, drv_en_i, hs_fine_i, ls_fine_i}) && rst_ni)
      error("gate, fine code or driver enable unknown");

    // A reset drops the gates at once, so its edges follow no fine-code or pulse rule
    rules_on = rst_ni && rst_q;
    rules_now = rules_on;
    hs_now = hs_i & drv_en_i;
    ls_now = ls_i & drv_en_i;
    for (int k = 0; k < NumPhases; k++) begin
      hs_fine[k] = int'(hs_fine_i[k]);
      ls_fine[k] = int'(ls_fine_i[k]);
    end

    // Order the edges of one clock by fine time, falling edges first at a tie
    for (int k = 0; k < NumPhases; k++) begin
      bit hs_edge_now;
      bit ls_edge_now;
      hs_edge_now = hs_now[k] != hs_q[k];
      ls_edge_now = ls_now[k] != ls_q[k];
      if (rules_on && hs_edge_now && hs_i[k] != hs_q[k] && hs_fine[k] != hs_fine_q[k])
        fine_error($sformatf(
                   "phase %0d high-side fine code %0d set in the clock of its edge", k, hs_fine[k]
                   ));
      if (rules_on && ls_edge_now && ls_i[k] != ls_q[k] && ls_fine[k] != ls_fine_q[k])
        fine_error($sformatf(
                   "phase %0d low-side fine code %0d set in the clock of its edge", k, ls_fine[k]));
      if (hs_edge_now && ls_edge_now && (ls_fine[k] < hs_fine[k] || (ls_fine[k] == hs_fine[k] && !ls_now[k]))) begin
        ls_edge(k, ls_now[k], cycle_i * FineSteps + ls_fine[k]);
        hs_edge(k, hs_now[k], cycle_i * FineSteps + hs_fine[k]);
      end else begin
        if (hs_edge_now) hs_edge(k, hs_now[k], cycle_i * FineSteps + hs_fine[k]);
        if (ls_edge_now) ls_edge(k, ls_now[k], cycle_i * FineSteps + ls_fine[k]);
      end
    end

    // Step the plant
    tb_plant_step(int'(hs_now), int'(ls_now), int'(hs_fine_i), int'(ls_fine_i), vout_o, vin_o,
                  temp_o, iph_o, strobe);
    strobe_o = strobe != 0;

    rst_q = rst_ni;
    hs_q = hs_now;
    ls_q = ls_now;
    hs_fine_q = hs_fine;
    ls_fine_q = ls_fine;
  end

  initial begin
    clear_history();
    strobe_o = 1'b0;
  end

endmodule
