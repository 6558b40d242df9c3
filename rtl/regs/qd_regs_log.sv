// Fault log FIFO

`include "qd_assert.svh"

module qd_regs_log
  import qd_pkg::*;
  import qd_regs_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            master_start_i,
    input  fault_event_t                    event_i,
    input  logic                            pop_i,
    input  logic                            clear_i,
    output logic         [   LogCountW-1:0] count_o,
    output logic         [LogOverflowW-1:0] overflow_o,
    output log_entry_t                      head_o,
    output logic                            overflow_event_o
);

  localparam logic [LogCountW-1:0] Full = LogCountW'(LogDepth);
  localparam logic [LogOverflowW-1:0] OverflowMax = '1;

  log_entry_t                    entry_q        [LogDepth];
  log_entry_t                    new_entry;
  logic       [     LogPtrW-1:0] wr_ptr_q;
  logic       [     LogPtrW-1:0] rd_ptr_q;
  logic       [   LogCountW-1:0] count_q;
  logic       [LogOverflowW-1:0] overflow_q;
  logic       [    LogTimeW-1:0] period_count_q;
  logic                          empty;
  logic                          full;
  logic                          do_pop;
  logic                          do_push;
  logic                          overflow;

  // Master periods since reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_count_q <= '0;
    end else if (master_start_i) begin
      period_count_q <= period_count_q + 1'b1;
    end
  end

  assign new_entry = '{
          time_stamp: period_count_q,
          code: event_i.code,
          phase: event_i.phase,
          response: event_i.response
      };

  // Push, pop and clear
  assign empty = (count_q == '0);
  assign full = (count_q == Full);
  assign do_pop = pop_i && !clear_i && !empty;
  assign do_push = event_i.valid && (clear_i || !full || do_pop);
  assign overflow = event_i.valid && !do_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
      overflow_q <= '0;
    end else if (clear_i) begin
      wr_ptr_q   <= LogPtrW'(do_push);
      rd_ptr_q   <= '0;
      count_q    <= LogCountW'(do_push);
      overflow_q <= '0;
    end else begin
      if (do_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + LogCountW'(do_push) - LogCountW'(do_pop);
      if (overflow && (overflow_q != OverflowMax)) begin
        overflow_q <= overflow_q + 1'b1;
      end
    end
  end

  // Entry storage
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < LogDepth; slot++) begin
      if (do_push && ((clear_i ? '0 : wr_ptr_q) == LogPtrW'(slot))) begin
        entry_q[slot] <= new_entry;
      end
    end
  end

  assign count_o          = count_q;
  assign overflow_o       = overflow_q;
  assign head_o           = empty ? '0 : entry_q[rd_ptr_q];
  assign overflow_event_o = overflow;

  `QD_ASSERT_IMPL(NoPopWhenEmpty_A, do_pop, !empty)
  `QD_ASSERT_IMPL(NoPushWhenFull_A, do_push, !full || do_pop || clear_i)
  `QD_ASSERT_IMPL(FullPushIsOverflow_A, event_i.valid && full && !pop_i && !clear_i, overflow)
  `QD_ASSERT_NEXT(OverflowCounted_A, overflow && (overflow_q != OverflowMax), overflow_q == $past
                  (overflow_q) + 1'b1)
  `QD_ASSERT(CountInRange_A, count_q <= Full)
  `QD_ASSERT(PointersMatchCount_A, LogPtrW'(wr_ptr_q - rd_ptr_q) == LogPtrW'(count_q))
  `QD_ASSERT_KNOWN(EventValidKnown_A, event_i.valid)

endmodule
