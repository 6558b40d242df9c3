// DPWM scheduled edge queue

`include "qd_assert.svh"

module qd_dpwm_queue
  import qd_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  qd_time_t   now_next_i,
    input  logic       push_i,
    input  dpwm_edge_t push_first_i,
    input  dpwm_edge_t push_second_i,
    input  logic       clear_i,
    input  logic       trim_i,
    output logic       head_valid_o,
    output fine_t      head_fine_o,
    output logic       rise_o,
    output logic       level_next_o,
    output logic       room_o
);

  localparam int unsigned Depth = 6;
  localparam int unsigned CountW = 3;

  // Entries
  dpwm_edge_t    [ Depth-1:0] entry_q;
  dpwm_edge_t    [ Depth-1:0] entry_d;
  logic          [CountW-1:0] count_q;
  logic          [CountW-1:0] count_d;
  logic          [CountW-1:0] count_popped;
  logic                       level_q;
  logic                       level_d;
  logic                       pop;
  qd_time_t                   head_gap;
  qd_fine_time_t              tail_at;

  // Release the head in its own coarse clock
  assign head_gap = entry_q[0].at[FineTimeW-1:FineW] - now_next_i;
  assign pop = (count_q != '0) && (head_gap == '0);
  assign level_d = clear_i ? 1'b0 : (pop ? entry_q[0].level : level_q);

  always_comb begin
    entry_d = entry_q;
    count_popped = count_q;
    if (pop) begin
      for (int i = 0; i < Depth - 1; i++) begin
        entry_d[i] = entry_q[i+1];
      end
      count_popped = count_q - CountW'(1);
    end
    count_d = count_popped;
    if (clear_i) begin
      count_d = '0;
    end else if (trim_i) begin
      count_d = (level_d && (count_popped != '0)) ? CountW'(1) : '0;
    end else if (push_i) begin
      for (int i = 0; i < Depth; i++) begin
        if (CountW'(i) == count_popped) begin
          entry_d[i] = push_first_i;
        end
        if (CountW'(i) == count_popped + CountW'(1)) begin
          entry_d[i] = push_second_i;
        end
      end
      count_d = count_popped + CountW'(2);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      count_q <= '0;
      level_q <= 1'b0;
    end else begin
      entry_q <= entry_d;
      count_q <= count_d;
      level_q <= level_d;
    end
  end

  assign head_valid_o = (count_q != '0);
  assign head_fine_o  = entry_q[0].at[FineW-1:0];
  assign rise_o       = pop && entry_q[0].level;
  assign room_o       = (count_popped <= CountW'(Depth - 2));
  assign tail_at      = entry_d[count_popped-CountW'(1)].at;
  assign level_next_o = level_d;

  // Queue checks
  `QD_ASSERT_IMPL(QueueRoom_A, push_i, count_popped <= CountW'(Depth - 2))
  `QD_ASSERT_IMPL(QueueFuture_A, push_i, $signed(push_first_i.at[FineTimeW-1:FineW] - now_next_i)
                  >= 2)
  `QD_ASSERT_IMPL(QueueOrder_A, push_i, $signed(push_second_i.at - push_first_i.at) >= 32)
  `QD_ASSERT_IMPL(QueueNoLateHead_A, count_q != '0, $signed(head_gap) >= 0)
  `QD_ASSERT_IMPL(QueueAlternate_A, push_i, push_first_i.level != push_second_i.level)
  `QD_ASSERT_IMPL(QueueAfterTail_A, push_i && (count_popped != '0) && !clear_i && !trim_i, $signed
                  (push_first_i.at - tail_at) >= 32)
  `QD_ASSERT(QueueCount_A, count_q <= CountW'(Depth))

endmodule
