// Grid position choice

`include "qd_assert.svh"

module qd_sample_gridpick
  import qd_pkg::*;
#(
    parameter int unsigned NumPos = 96,
    parameter int unsigned PosW = 7,
    parameter logic [PosW-1:0] PosFirst = 7'd1,
    parameter logic [PosW-1:0] PosLast = 7'd95
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [NumPos-1:0] record_i,
    input  logic [  PosW-1:0] pos_i,
    input  logic [  PosW-1:0] grid_pos_i,
    input  logic [  PosW-1:0] grid_min_i,
    input  logic [  PosW-1:0] grid_max_i,
    input  logic              grid_auto_i,
    output logic [  PosW-1:0] pos_next_o
);

  localparam int unsigned GroupW = 16;
  localparam int unsigned NumGroups = NumPos / GroupW;
  localparam int unsigned IdxW = 4;

  typedef logic [PosW-1:0] pos_t;

  function automatic pos_t clamp_pos(pos_t value);
    if (value < PosFirst) begin
      return PosFirst;
    end else if (value > PosLast) begin
      return PosLast;
    end
    return value;
  endfunction

  // Stage 1 registers
  pos_t                           low_q;
  pos_t                           high_q;
  pos_t                           fixed_q;
  pos_t                           pos_q;
  logic                           auto_q;
  logic [   NumPos-1:0]           record_q;

  // Stage 2 registers
  pos_t                           cur_q;
  pos_t                           fixed_2q;
  logic                           auto_2q;
  logic [   NumPos-1:0]           clear_q;

  // Stage 3 registers
  pos_t                           cur_3q;
  pos_t                           fixed_3q;
  logic                           auto_3q;
  logic                           cur_clear_q;
  logic [   NumPos-1:0]           up_q;
  logic [   NumPos-1:0]           down_q;

  // Stage 4 registers
  pos_t                           cur_4q;
  pos_t                           fixed_4q;
  logic                           auto_4q;
  logic                           cur_clear_4q;
  logic [NumGroups-1:0]           up_any_q;
  logic [NumGroups-1:0][IdxW-1:0] up_idx_q;
  logic [NumGroups-1:0]           down_any_q;
  logic [NumGroups-1:0][IdxW-1:0] down_idx_q;

  // Stage 5 registers
  pos_t                           cur_5q;
  pos_t                           fixed_5q;
  logic                           auto_5q;
  logic                           cur_clear_5q;
  logic                           up_found_q;
  pos_t                           up_pos_q;
  logic                           down_found_q;
  pos_t                           down_pos_q;

  pos_t                           pos_next_q;
  pos_t                           low_clamped;
  pos_t                           high_clamped;

  // Clamp the limits
  assign low_clamped  = clamp_pos(grid_min_i);
  assign high_clamped = clamp_pos(grid_max_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q    <= PosFirst;
      high_q   <= PosFirst;
      fixed_q  <= PosFirst;
      pos_q    <= PosFirst;
      auto_q   <= 1'b0;
      record_q <= '0;
    end else begin
      low_q    <= low_clamped;
      high_q   <= (high_clamped < low_clamped) ? low_clamped : high_clamped;
      fixed_q  <= clamp_pos(grid_pos_i);
      pos_q    <= pos_i;
      auto_q   <= grid_auto_i;
      record_q <= record_i;
    end
  end

  // Mark clear positions in range
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q    <= PosFirst;
      fixed_2q <= PosFirst;
      auto_2q  <= 1'b0;
      clear_q  <= '0;
    end else begin
      if (pos_q < low_q) begin
        cur_q <= low_q;
      end else if (pos_q > high_q) begin
        cur_q <= high_q;
      end else begin
        cur_q <= pos_q;
      end
      fixed_2q <= fixed_q;
      auto_2q  <= auto_q;
      for (int i = 0; i < NumPos; i++) begin
        clear_q[i] <= !record_q[i] && (pos_t'(i) >= low_q) && (pos_t'(i) <= high_q);
      end
    end
  end

  // Split clear positions around the current one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_3q      <= PosFirst;
      fixed_3q    <= PosFirst;
      auto_3q     <= 1'b0;
      cur_clear_q <= 1'b0;
      up_q        <= '0;
      down_q      <= '0;
    end else begin
      cur_3q      <= cur_q;
      fixed_3q    <= fixed_2q;
      auto_3q     <= auto_2q;
      cur_clear_q <= clear_q[cur_q];
      for (int i = 0; i < NumPos; i++) begin
        up_q[i]   <= clear_q[i] && (pos_t'(i) >= cur_q);
        down_q[i] <= clear_q[i] && (pos_t'(i) <= cur_q);
      end
    end
  end

  // Encode per group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_4q       <= PosFirst;
      fixed_4q     <= PosFirst;
      auto_4q      <= 1'b0;
      cur_clear_4q <= 1'b0;
      up_any_q     <= '0;
      up_idx_q     <= '0;
      down_any_q   <= '0;
      down_idx_q   <= '0;
    end else begin
      cur_4q       <= cur_3q;
      fixed_4q     <= fixed_3q;
      auto_4q      <= auto_3q;
      cur_clear_4q <= cur_clear_q;
      for (int g = 0; g < NumGroups; g++) begin
        up_any_q[g]   <= |up_q[g*GroupW+:GroupW];
        down_any_q[g] <= |down_q[g*GroupW+:GroupW];
        up_idx_q[g]   <= '0;
        down_idx_q[g] <= '0;
        for (int b = GroupW - 1; b >= 0; b--) begin
          if (up_q[g*GroupW+b]) begin
            up_idx_q[g] <= IdxW'(b);
          end
        end
        for (int b = 0; b < GroupW; b++) begin
          if (down_q[g*GroupW+b]) begin
            down_idx_q[g] <= IdxW'(b);
          end
        end
      end
    end
  end

  // Combine the groups
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_5q       <= PosFirst;
      fixed_5q     <= PosFirst;
      auto_5q      <= 1'b0;
      cur_clear_5q <= 1'b0;
      up_found_q   <= 1'b0;
      up_pos_q     <= PosFirst;
      down_found_q <= 1'b0;
      down_pos_q   <= PosFirst;
    end else begin
      cur_5q       <= cur_4q;
      fixed_5q     <= fixed_4q;
      auto_5q      <= auto_4q;
      cur_clear_5q <= cur_clear_4q;
      up_found_q   <= |up_any_q;
      down_found_q <= |down_any_q;
      up_pos_q     <= PosFirst;
      down_pos_q   <= PosFirst;
      for (int g = NumGroups - 1; g >= 0; g--) begin
        if (up_any_q[g]) begin
          up_pos_q <= pos_t'(g * GroupW) + pos_t'(up_idx_q[g]);
        end
      end
      for (int g = 0; g < NumGroups; g++) begin
        if (down_any_q[g]) begin
          down_pos_q <= pos_t'(g * GroupW) + pos_t'(down_idx_q[g]);
        end
      end
    end
  end

  // Choose the nearest clear position, the later one on a tie
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_next_q <= PosFirst;
    end else if (!auto_5q) begin
      pos_next_q <= fixed_5q;
    end else if (cur_clear_5q) begin
      pos_next_q <= cur_5q;
    end else if (up_found_q && down_found_q) begin
      pos_next_q <= ((up_pos_q - cur_5q) <= (cur_5q - down_pos_q)) ? up_pos_q : down_pos_q;
    end else if (up_found_q) begin
      pos_next_q <= up_pos_q;
    end else if (down_found_q) begin
      pos_next_q <= down_pos_q;
    end else begin
      pos_next_q <= cur_5q;
    end
  end

  assign pos_next_o = pos_next_q;

  `QD_ASSERT(PosInRange_A, (pos_next_o >= PosFirst) && (pos_next_o <= PosLast))

endmodule
