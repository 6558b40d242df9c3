// Own-edge blanking windows

`include "qd_assert.svh"

module qd_sample_own
  import qd_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  qd_time_t                        now_i,
    input  phase_timing_t [  NumPhases-1:0] timing_i,
    input  logic          [            7:0] own_before_i,
    input  logic          [            7:0] own_after_i,
    input  dead_t                           dead_rise_i,
    input  dead_t                           dead_fall_i,
    output logic          [2*NumPhases-1:0] prev_valid_o,
    output qd_fine_time_t [2*NumPhases-1:0] prev_time_o,
    output logic          [2*NumPhases-1:0] recent_valid_o,
    output qd_fine_time_t [2*NumPhases-1:0] recent_time_o,
    output logic                            own_o
);

  // The window test reads the bus this many clocks ahead of the tested clock.
  localparam int unsigned Lookahead = 4;
  localparam int unsigned NumSources = 2 * NumPhases;
  localparam int unsigned NumCands = 2 * NumSources;
  localparam int unsigned BoundW = 13;

  logic          [NumSources-1:0] bus_valid;
  qd_fine_time_t [NumSources-1:0] bus_time;

  logic          [NumSources-1:0] prev_valid_q;
  qd_fine_time_t [NumSources-1:0] prev_time_q;
  logic          [NumSources-1:0] recent_valid_q;
  qd_fine_time_t [NumSources-1:0] recent_time_q;
  logic          [NumSources-1:0] recent_valid_d;
  qd_fine_time_t [NumSources-1:0] recent_time_d;
  logic          [NumSources-1:0] replaced;
  logic          [NumSources-1:0] replaced_q;
  logic          [NumSources-1:0] stale_q;

  logic          [  NumCands-1:0] cand_valid_q;
  qd_fine_time_t [  NumCands-1:0] cand_time_q;
  qd_time_t                       test_time_q;
  qd_fine_time_t [NumSources-1:0] age;

  logic          [  NumCands-1:0] diff_valid_q;
  qd_fine_time_t [  NumCands-1:0] diff_q;
  logic          [  NumCands-1:0] hit_q;
  logic                           own_q;

  dead_t                          dead_rise;
  dead_t                          dead_fall;
  logic          [    BoundW-1:0] low_rise_q;
  logic          [    BoundW-1:0] high_rise_q;
  logic          [    BoundW-1:0] low_fall_q;
  logic          [    BoundW-1:0] high_fall_q;
  qd_fine_time_t                  low_rise_2q;
  logic          [    BoundW-1:0] high_rise_2q;
  qd_fine_time_t                  low_fall_2q;
  logic          [    BoundW-1:0] high_fall_2q;

  // Use the dead times of the channels
  assign dead_rise = dead_time_effective(dead_rise_i);
  assign dead_fall = dead_time_effective(dead_fall_i);

  // Flatten the bus into sources
  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      bus_valid[2*k]   = timing_i[k].next_rise_valid;
      bus_time[2*k]    = timing_i[k].next_rise;
      bus_valid[2*k+1] = timing_i[k].next_fall_valid;
      bus_time[2*k+1]  = timing_i[k].next_fall;
    end
  end

  // Track the last replaced value of every source
  always_comb begin
    for (int s = 0; s < NumSources; s++) begin
      replaced[s] = prev_valid_q[s] && (!bus_valid[s] || (bus_time[s] != prev_time_q[s]));
      if (replaced[s]) begin
        recent_valid_d[s] = 1'b1;
        recent_time_d[s]  = prev_time_q[s];
      end else begin
        recent_valid_d[s] = recent_valid_q[s] && !(stale_q[s] && !replaced_q[s]);
        recent_time_d[s]  = recent_time_q[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q   <= '0;
      prev_time_q    <= '0;
      recent_valid_q <= '0;
      recent_time_q  <= '0;
      replaced_q     <= '0;
    end else begin
      prev_valid_q   <= bus_valid;
      prev_time_q    <= bus_time;
      recent_valid_q <= recent_valid_d;
      recent_time_q  <= recent_time_d;
      replaced_q     <= replaced;
    end
  end

  // Register candidates and window bounds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= '0;
      cand_time_q  <= '0;
      test_time_q  <= '0;
      low_rise_q   <= '0;
      high_rise_q  <= '0;
      low_fall_q   <= '0;
      high_fall_q  <= '0;
    end else begin
      for (int s = 0; s < NumSources; s++) begin
        cand_valid_q[s]            <= bus_valid[s];
        cand_time_q[s]             <= bus_time[s];
        cand_valid_q[NumSources+s] <= recent_valid_d[s];
        cand_time_q[NumSources+s]  <= recent_time_d[s];
      end
      test_time_q <= now_i + qd_time_t'(Lookahead);
      low_rise_q  <= {1'b0, own_before_i, 4'b0000} + BoundW'(dead_rise);
      high_rise_q <= {1'b0, own_after_i, 4'b0000};
      low_fall_q  <= {1'b0, own_before_i, 4'b0000};
      high_fall_q <= {1'b0, own_after_i, 4'b0000} + BoundW'(dead_fall);
    end
  end

  // Age the recent edges
  always_comb begin
    for (int s = 0; s < NumSources; s++) begin
      age[s] = {test_time_q, 4'b0000} - cand_time_q[NumSources+s];
    end
  end

  // Subtract edge times from the tested clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_valid_q <= '0;
      diff_q       <= '0;
      stale_q      <= '0;
      low_rise_2q  <= '0;
      high_rise_2q <= '0;
      low_fall_2q  <= '0;
      high_fall_2q <= '0;
    end else begin
      for (int c = 0; c < NumCands; c++) begin
        diff_valid_q[c] <= cand_valid_q[c];
        diff_q[c]       <= {test_time_q, 4'b0000} - cand_time_q[c];
      end
      // Drop recent edges more than a quarter of the time range old, long before a wrap.
      for (int s = 0; s < NumSources; s++) begin
        stale_q[s] <= cand_valid_q[NumSources+s] && (age[s][FineTimeW-1-:2] == 2'b01);
      end
      low_rise_2q  <= -{7'd0, low_rise_q};
      high_rise_2q <= high_rise_q;
      low_fall_2q  <= -{7'd0, low_fall_q};
      high_fall_2q <= high_fall_q;
    end
  end

  // Compare against the window bounds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= '0;
    end else begin
      for (int c = 0; c < NumCands; c++) begin
        if ((c % 2) == 0) begin
          hit_q[c] <= diff_valid_q[c] && ($signed(diff_q[c]) >= $signed(low_rise_2q)) &&
              ($signed(diff_q[c]) <= $signed({7'd0, high_rise_2q}));
        end else begin
          hit_q[c] <= diff_valid_q[c] && ($signed(diff_q[c]) >= $signed(low_fall_2q)) &&
              ($signed(diff_q[c]) <= $signed({7'd0, high_fall_2q}));
        end
      end
    end
  end

  // Merge the hits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_q <= 1'b0;
    end else begin
      own_q <= |hit_q;
    end
  end

  assign own_o          = own_q;
  assign prev_valid_o   = prev_valid_q;
  assign prev_time_o    = prev_time_q;
  assign recent_valid_o = recent_valid_q;
  assign recent_time_o  = recent_time_q;

  `QD_ASSERT_KNOWN(OwnKnown_A, own_o)

endmodule
