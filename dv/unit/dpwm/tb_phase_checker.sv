// Gate invariant checker for one phase

// Works on the fine-resolved edges from the two edge cells of a phase. The
// events of one coarse edge arrive together and are taken in time order, a
// fall before a rise at the same fine time. State is updated with blocking
// assignments because the second event of a clock needs the first one's.
module tb_phase_checker #(
    parameter int Phase = 0
) (
    input logic   clk_i,
    input logic   rst_ni,
    input longint cycle_i,
    input logic   hs_edge_i,
    input logic   hs_level_i,
    input longint hs_time_i,
    input logic   ls_edge_i,
    input logic   ls_level_i,
    input longint ls_time_i,
    input logic   kill_i,
    input logic   force_on_i,
    input int     cause_i,
    input int     dead_hs_i,
    input int     dead_ls_i,
    input int     min_on_i,
    input int     min_off_i
);
  import tb_dpwm_pkg::*;

  localparam int Depth = 8;

  logic   hs_level_q;
  logic   ls_level_q;
  longint hs_rise_q;
  longint hs_fall_q;
  longint ls_fall_q;
  bit     hs_fall_seen_q;
  bit     ls_fall_seen_q;
  bit     hs_rise_seen_q;

  // Input history, element 0 is the clock being sampled
  logic   kill_history   [Depth];
  logic   force_history  [Depth];
  int     cause_history  [Depth];
  int     dead_hs_history[Depth];
  int     dead_ls_history[Depth];
  int     min_on_history [Depth];
  int     min_off_history[Depth];

  // Keep the smaller of two figures, -1 meaning none yet
  function automatic longint keep_min(longint old_value, longint new_value);
    if (old_value < 0 || new_value < old_value) return new_value;
    return old_value;
  endfunction

  // Age of a clock, clipped to the history
  function automatic int age_of(longint clock);
    longint age;
    age = cycle_i - clock;
    if (age < 0) return 0;
    if (age >= Depth) return Depth - 1;
    return int'(age);
  endfunction

  // Take one high-side edge; the gate decision for coarse clock c was made in c - 1
  task automatic take_hs(logic level, longint edge_time);
    string  where;
    longint coarse;
    int     decided;
    coarse = edge_time / FineSteps;
    decided = age_of(coarse - 1);
    where = $sformatf("phase %0d HS %s at %s", Phase, level ? "rise" : "fall", fine_str(edge_time));
    if (level) begin
      check(!ls_level_q, {where, ": LS still high"});
      check(cause_history[age_of(coarse)] == 1 || force_history[decided], {
            where, ": neither a scheduled turn-on nor a force-on"});
      if (ls_fall_seen_q) begin
        check(edge_time - ls_fall_q >= longint'(dead_hs_history[decided]), $sformatf(
              "%s: dead time %0d below %0d", where, edge_time - ls_fall_q, dead_hs_history[decided]
              ));
        stat_min_dead_hs[Phase] = keep_min(stat_min_dead_hs[Phase], edge_time - ls_fall_q);
      end
      if (hs_fall_seen_q) begin
        check(edge_time - hs_fall_q >= longint'(min_off_history[decided]), $sformatf(
              "%s: off interval %0d below off_min %0d",
              where,
              edge_time - hs_fall_q,
              min_off_history[decided]
              ));
        stat_min_off[Phase] = keep_min(stat_min_off[Phase], edge_time - hs_fall_q);
      end
      hs_rise_q      = edge_time;
      hs_rise_seen_q = 1'b1;
      hs_level_q     = 1'b1;
    end else begin
      if (hs_rise_seen_q) begin
        if (kill_history[decided]) begin
          stat_kill_cuts[Phase]++;
        end else begin
          check(edge_time - hs_rise_q >= longint'(min_on_history[decided]), $sformatf(
                "%s: pulse %0d below on_min %0d",
                where,
                edge_time - hs_rise_q,
                min_on_history[decided]
                ));
          stat_min_on[Phase] = keep_min(stat_min_on[Phase], edge_time - hs_rise_q);
        end
        stat_pulses[Phase]++;
      end
      hs_fall_q      = edge_time;
      hs_fall_seen_q = 1'b1;
      hs_level_q     = 1'b0;
    end
  endtask

  // Take one low-side edge
  task automatic take_ls(logic level, longint edge_time);
    string where;
    int    decided;
    decided = age_of(edge_time / FineSteps - 1);
    where = $sformatf("phase %0d LS %s at %s", Phase, level ? "rise" : "fall", fine_str(edge_time));
    if (level) begin
      check(!hs_level_q, {where, ": HS still high"});
      if (hs_fall_seen_q) begin
        check(edge_time - hs_fall_q >= longint'(dead_ls_history[decided]), $sformatf(
              "%s: dead time %0d below %0d", where, edge_time - hs_fall_q, dead_ls_history[decided]
              ));
        stat_min_dead_ls[Phase] = keep_min(stat_min_dead_ls[Phase], edge_time - hs_fall_q);
      end
      ls_level_q = 1'b1;
    end else begin
      ls_fall_q      = edge_time;
      ls_fall_seen_q = 1'b1;
      ls_level_q     = 1'b0;
    end
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hs_level_q     = 1'b0;
      ls_level_q     = 1'b0;
      hs_rise_q      = 0;
      hs_fall_q      = 0;
      ls_fall_q      = 0;
      hs_fall_seen_q = 1'b0;
      ls_fall_seen_q = 1'b0;
      hs_rise_seen_q = 1'b0;
    end else begin
      // Shift the input history
      for (int i = Depth - 1; i > 0; i--) begin
        kill_history[i]    = kill_history[i-1];
        force_history[i]   = force_history[i-1];
        cause_history[i]   = cause_history[i-1];
        dead_hs_history[i] = dead_hs_history[i-1];
        dead_ls_history[i] = dead_ls_history[i-1];
        min_on_history[i]  = min_on_history[i-1];
        min_off_history[i] = min_off_history[i-1];
      end
      kill_history[0]    = kill_i;
      force_history[0]   = force_on_i;
      cause_history[0]   = cause_i;
      dead_hs_history[0] = dead_hs_i;
      dead_ls_history[0] = dead_ls_i;
      min_on_history[0]  = min_on_i;
      min_off_history[0] = min_off_i;

      // Take both events in time order, a fall first on a tie
      if (hs_edge_i && ls_edge_i) begin
        if (hs_time_i < ls_time_i || (hs_time_i == ls_time_i && !hs_level_i)) begin
          take_hs(hs_level_i, hs_time_i);
          take_ls(ls_level_i, ls_time_i);
        end else begin
          take_ls(ls_level_i, ls_time_i);
          take_hs(hs_level_i, hs_time_i);
        end
      end else if (hs_edge_i) begin
        take_hs(hs_level_i, hs_time_i);
      end else if (ls_edge_i) begin
        take_ls(ls_level_i, ls_time_i);
      end
    end
  end

endmodule
