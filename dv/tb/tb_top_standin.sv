// Open-loop stand-in for the block, used to test the testbench models

module tb_top_standin
  import qd_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic      [11:0]      paddr_i,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic      [31:0]      pwdata_i,
    input  logic      [ 3:0]      pstrb_i,
    input  logic      [ 2:0]      pprot_i,
    output logic      [31:0]      prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    input  logic                  en_i,
    output logic                  pgood_o,
    output logic                  fault_o,
    output logic                  irq_o,
    input  logic      [11:0]      track_code_i,
    input  logic                  track_valid_i,
    output logic                  vout_req_o,
    input  logic      [11:0]      vout_data_i,
    input  logic                  vout_valid_i,
    output logic      [ 5:0]      iph_req_o,
    input  logic      [ 5:0][9:0] iph_data_i,
    input  logic      [ 5:0]      iph_valid_i,
    output logic                  aux_req_o,
    output aux_chan_e             aux_chan_o,
    input  logic      [11:0]      aux_data_i,
    input  logic                  aux_valid_i,
    input  logic      [ 5:0]      ocp_cmp_i,
    input  logic      [ 5:0]      zcd_cmp_i,
    input  logic                  ovp_cmp_i,
    output logic      [ 7:0]      ocp_thr_o,
    output logic      [11:0]      ovp_thr_o,
    input  logic                  inv_strobe_i,
    output logic      [ 5:0]      hs_o,
    output logic      [ 5:0]      ls_o,
    output logic      [ 5:0][3:0] hs_fine_o,
    output logic      [ 5:0][3:0] ls_fine_o,
    output logic      [ 5:0]      drv_en_o
);
  // Settings, in clocks and fine steps
  int     period = 1200;
  int     on_fine = 4800;
  int     dead_rise = 96;
  int     dead_fall = 64;
  int     phase_fine             [6] = '{0, 3205, 6410, 9615, 12820, 16025};
  int     vout_pos = 50;
  int     iph_pos = 30;
  int     extra_vout_at = -1;
  bit     running = 1'b0;

  // Scheduled edges of each gate, fine times
  longint hs_edges               [6]                                        [$];
  longint ls_edges               [6]                                        [$];
  bit     hs_levels              [6]                                        [$];
  bit     ls_levels              [6]                                        [$];
  longint planned                [$];
  longint transitions            [$];
  bit     log_transitions = 1'b0;
  longint now = 0;

  // Queue one period of phase k starting at fine time start
  function automatic void plan_period(int k, longint start);
    longint rise;
    longint fall;
    rise = start + 16;
    fall = rise + on_fine;
    ls_edges[k].push_back(rise - dead_rise);
    ls_levels[k].push_back(1'b0);
    hs_edges[k].push_back(rise);
    hs_levels[k].push_back(1'b1);
    hs_edges[k].push_back(fall);
    hs_levels[k].push_back(1'b0);
    ls_edges[k].push_back(fall + dead_fall);
    ls_levels[k].push_back(1'b1);
    planned.push_back(rise);
  endfunction

  // Drive one gate for the next clock. The code holds in the clock of an edge and
  // in the clock after it, and otherwise shows the fine part of the next edge.
  function automatic void step_gate(int k, bit high_side, logic level, logic previous,
                                    logic [3:0] fine, longint next_clock, output logic next_level,
                                    output logic [3:0] next_fine);
    longint head;
    bit     head_level;
    bit     have_head;
    have_head  = high_side ? hs_edges[k].size() > 0 : ls_edges[k].size() > 0;
    head       = !have_head ? 0 : high_side ? hs_edges[k][0] : ls_edges[k][0];
    head_level = !have_head ? 1'b0 : high_side ? hs_levels[k][0] : ls_levels[k][0];
    next_level = level;
    next_fine  = fine;
    if (have_head && (head >> 4) == next_clock) begin
      next_level = head_level;
      if (log_transitions && next_level != level)
        transitions.push_back(
            head * 32 + longint'(4 * k) + (high_side ? 2 : 0) + longint'(next_level));
      if (high_side) begin
        void'(hs_edges[k].pop_front());
        void'(hs_levels[k].pop_front());
      end else begin
        void'(ls_edges[k].pop_front());
        void'(ls_levels[k].pop_front());
      end
    end else if (level == previous && have_head) begin
      next_fine = 4'(head & 15);
    end
  endfunction

  // Gates and requests
  logic [5:0] hs_prev;
  logic [5:0] ls_prev;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hs_o       <= '0;
      ls_o       <= '0;
      hs_fine_o  <= '0;
      ls_fine_o  <= '0;
      drv_en_o   <= '0;
      vout_req_o <= 1'b0;
      iph_req_o  <= '0;
      aux_req_o  <= 1'b0;
      aux_chan_o <= AuxVin;
      hs_prev    <= '0;
      ls_prev    <= '0;
      now = 0;
    end else begin
      longint next_clock;
      int     position;
      next_clock = now + 1;
      position   = int'(next_clock % period);

      // Plan the next period of every phase two hundred clocks ahead
      if (running && position == period - 200)
        for (int k = 0; k < 6; k++) plan_period(k, 16 * (next_clock + 200) + phase_fine[k]);

      for (int k = 0; k < 6; k++) begin
        logic       level;
        logic [3:0] fine;
        step_gate(k, 1'b1, hs_o[k], hs_prev[k], hs_fine_o[k], next_clock, level, fine);
        hs_o[k]      <= level;
        hs_fine_o[k] <= fine;
        step_gate(k, 1'b0, ls_o[k], ls_prev[k], ls_fine_o[k], next_clock, level, fine);
        ls_o[k]      <= level;
        ls_fine_o[k] <= fine;
      end
      hs_prev <= hs_o;
      ls_prev <= ls_o;
      drv_en_o <= running ? 6'h3F : 6'h00;

      // Requests on fixed grids
      vout_req_o <= (position % 100 == vout_pos) || (next_clock == longint'(extra_vout_at));
      iph_req_o <= (position % 50 == iph_pos) ? 6'h3F : 6'h00;
      aux_req_o <= (position == 10) || (position == 610);
      aux_chan_o <= (position == 610) ? AuxTemp : AuxVin;
      now = next_clock;
    end
  end

  // The stand-in has no registers
  assign prdata_o  = '0;
  assign pready_o  = 1'b1;
  assign pslverr_o = 1'b0;
  assign pgood_o   = 1'b0;
  assign fault_o   = 1'b0;
  assign irq_o     = 1'b0;
  assign ocp_thr_o = 8'd200;
  assign ovp_thr_o = 12'd3450;

endmodule
