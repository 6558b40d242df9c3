// Vout grid and auxiliary scheduler

`include "qd_assert.svh"

module qd_sample_grid
  import qd_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              master_start_i,
    input  period_t           period_i,
    input  logic        [6:0] grid_pos_i,
    input  logic        [6:0] grid_min_i,
    input  logic        [6:0] grid_max_i,
    input  logic              grid_auto_i,
    input  logic        [3:0] temp_every_i,
    input  logic              own_i,
    input  phase_mask_t       running_i,
    output logic              vout_req_o,
    output tag_t              vout_tag_o,
    output logic              unaligned_o,
    output logic              point_o,
    output logic              point_drop_o,
    output logic              aux_req_o,
    output aux_chan_e         aux_chan_o,
    output due_tag_t          due_tag_o
);

  localparam int unsigned NumPos = 96;
  localparam int unsigned PosW = 7;
  localparam logic [PosW-1:0] PosFirst = 7'd1;
  localparam logic [PosW-1:0] PosLast = 7'd95;
  localparam int unsigned SegW = 4;
  localparam logic [SegW-1:0] SegIdle = SegW'(GridPoints);
  localparam int unsigned StepW = 8;
  localparam int unsigned RemW = 4;
  localparam int unsigned ProdW = PeriodW + 12;
  localparam int unsigned ReciprocalShift = 15;
  localparam int unsigned SinceW = 7;
  localparam logic [SinceW-1:0] SinceMax = '1;
  localparam int unsigned DueW = 6;
  localparam logic [DueW-1:0] DueLoad = DueW'(AdcLatencyMax + 1 + MainPathLatency + 1);

  typedef logic [PosW-1:0] pos_t;

  // Period split
  period_t                   period_q;
  logic        [  ProdW-1:0] prod_high_q;
  logic        [  ProdW-1:0] prod_low_q;
  logic        [  StepW-1:0] quot_q;
  period_t                   period_2q;
  logic        [  StepW-1:0] quot_2q;
  logic        [   RemW-1:0] rem_q;
  logic        [  ProdW-1:0] prod_sum;
  logic        [PeriodW-1:0] twelve_quot;

  // Segment walk
  logic        [   SegW-1:0] seg_q;
  logic        [  StepW-1:0] offset_q;
  logic        [   RemW-1:0] acc_q;
  logic        [  StepW-1:0] step_last_q;
  logic        [   SegW-1:0] seg_cur;
  logic        [  StepW-1:0] offset_cur;
  logic        [   RemW-1:0] acc_cur;
  logic        [   SegW-1:0] seg_next;
  logic        [  StepW-1:0] offset_next;
  logic        [   RemW-1:0] acc_next;
  logic        [     RemW:0] acc_sum;
  logic                      acc_carry;

  // Position and record
  pos_t                      pos_q;
  pos_t                      pos_next;
  pos_t                      pos_use;
  logic                      drop_first_q;
  logic                      drop_first;
  logic        [ NumPos-1:0] record_q;
  logic        [ NumPos-1:0] record_done_q;
  logic        [ NumPos-1:0] record_hit;

  // Requests
  logic                      point_d;
  logic                      drop_d;
  logic                      point_q;
  logic                      point_drop_q;
  logic                      vout_req_q;
  logic        [ SinceW-1:0] since_vout_q;
  logic        [ SinceW-1:0] since_aux_q;
  tag_t                      tag_q;
  tag_t                      vout_tag_q;
  logic                      aux_req_q;
  aux_chan_e                 aux_chan_q;
  logic        [        3:0] temp_count_q;

  // Channels seen by the record
  phase_mask_t               run_start_q;
  phase_mask_t               run_start_2q;
  phase_mask_t               covered_q;

  // Due tag
  logic        [   DueW-1:0] due_count_q;
  tag_t                      due_pending_q;
  due_tag_t                  due_q;

  // Split the period by twelve with a reciprocal multiply
  assign prod_sum    = prod_high_q + prod_low_q;
  assign twelve_quot = {quot_q, 3'b000} + {1'b0, quot_q, 2'b00};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q    <= '0;
      prod_high_q <= '0;
      prod_low_q  <= '0;
      quot_q      <= '0;
      period_2q   <= '0;
      quot_2q     <= '0;
      rem_q       <= '0;
    end else begin
      if (master_start_i) begin
        period_q <= period_i;
      end
      // 2731 = 2^11 + 2^9 + 2^7 + 2^5 + 2^3 + 2^1 + 2^0
      prod_high_q <= (ProdW'(period_q) << 11) + (ProdW'(period_q) << 9) + (ProdW'(period_q) << 7);
      prod_low_q <= (ProdW'(period_q) << 5) + (ProdW'(period_q) << 3) + (ProdW'(period_q) << 1) +
          ProdW'(period_q);
      quot_q <= StepW'(prod_sum >> ReciprocalShift);
      period_2q <= period_q;
      quot_2q <= quot_q;
      rem_q <= RemW'(period_2q - twelve_quot);
    end
  end

  // Walk the segments
  assign seg_cur    = master_start_i ? '0 : seg_q;
  assign offset_cur = master_start_i ? '0 : offset_q;
  assign acc_cur    = master_start_i ? '0 : acc_q;
  assign acc_sum    = {1'b0, acc_cur} + {1'b0, rem_q};
  assign acc_carry  = acc_sum >= (RemW + 1)'(GridPoints);

  always_comb begin
    seg_next    = seg_cur;
    offset_next = offset_cur;
    acc_next    = acc_cur;
    if (seg_cur != SegIdle) begin
      if (offset_cur == step_last_q) begin
        seg_next    = seg_cur + SegW'(1);
        offset_next = '0;
        acc_next    = acc_carry ? RemW'(acc_sum - (RemW + 1)'(GridPoints)) : RemW'(acc_sum);
      end else begin
        offset_next = offset_cur + StepW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_q       <= SegIdle;
      offset_q    <= '0;
      acc_q       <= '0;
      step_last_q <= '1;
    end else begin
      seg_q       <= seg_next;
      offset_q    <= offset_next;
      acc_q       <= acc_next;
      // The step is one clock late after a boundary, which the segment length hides.
      step_last_q <= quot_2q + StepW'(acc_carry) - StepW'(1);
    end
  end

  // Pick the position for the next period
  qd_sample_gridpick #(
      .NumPos  (NumPos),
      .PosW    (PosW),
      .PosFirst(PosFirst),
      .PosLast (PosLast)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .record_i   (record_done_q),
      .pos_i      (pos_q),
      .grid_pos_i (grid_pos_i),
      .grid_min_i (grid_min_i),
      .grid_max_i (grid_max_i),
      .grid_auto_i(grid_auto_i),
      .pos_next_o (pos_next)
  );

  assign pos_use    = master_start_i ? pos_next : pos_q;
  assign drop_first = master_start_i ? (pos_next < pos_q) : drop_first_q;

  // Record blocked positions
  always_comb begin
    record_hit = '0;
    if ((seg_cur != SegIdle) && (offset_cur < StepW'(NumPos))) begin
      record_hit[offset_cur[PosW-1:0]] = own_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q         <= PosFirst;
      drop_first_q  <= 1'b0;
      record_q      <= '0;
      record_done_q <= '0;
    end else begin
      if (master_start_i) begin
        pos_q         <= pos_next;
        drop_first_q  <= pos_next < pos_q;
        record_done_q <= record_q;
        record_q      <= record_hit;
      end else begin
        record_q <= record_q | record_hit;
      end
    end
  end

  // Note the channels that ran through the recorded period
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_start_q  <= '0;
      run_start_2q <= '0;
      covered_q    <= '0;
    end else if (master_start_i) begin
      run_start_q  <= running_i;
      run_start_2q <= run_start_q;
      covered_q    <= run_start_q & run_start_2q;
    end
  end

  // A channel the record has not seen can block the position of this period
  assign unaligned_o = (running_i & ~covered_q) != '0;

  // Issue grid points
  assign point_d = (seg_next != SegIdle) && (offset_next == StepW'(pos_use));
  assign drop_d = ((seg_next == '0) && drop_first) || vout_req_q ||
      (since_vout_q < SinceW'(VoutReqSpacing - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_q      <= 1'b0;
      point_drop_q <= 1'b0;
      vout_req_q   <= 1'b0;
      vout_tag_q   <= '0;
      tag_q        <= '0;
      since_vout_q <= SinceMax;
    end else begin
      point_q      <= point_d;
      point_drop_q <= point_d && drop_d;
      vout_req_q   <= point_d && !drop_d;
      if (point_d && !drop_d) begin
        vout_tag_q <= tag_q;
        tag_q      <= tag_q + TagW'(1);
      end
      if (vout_req_q) begin
        since_vout_q <= SinceW'(1);
      end else if (since_vout_q != SinceMax) begin
        since_vout_q <= since_vout_q + SinceW'(1);
      end
    end
  end

  // Issue temperature or Vin at point 1 and Vin with every other Vout request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aux_req_q    <= 1'b0;
      aux_chan_q   <= AuxVin;
      temp_count_q <= '0;
      since_aux_q  <= SinceMax;
    end else begin
      aux_req_q  <= 1'b0;
      aux_chan_q <= AuxVin;
      if (point_d && !drop_d) begin
        aux_req_q <= 1'b1;
      end
      if (point_d && (seg_next == SegW'(1))) begin
        aux_req_q  <= 1'b1;
        aux_chan_q <= (temp_count_q == '0) ? AuxTemp : AuxVin;
        if (temp_count_q >= temp_every_i) begin
          temp_count_q <= '0;
        end else begin
          temp_count_q <= temp_count_q + 4'd1;
        end
      end
      if (aux_req_q) begin
        since_aux_q <= SinceW'(1);
      end else if (since_aux_q != SinceMax) begin
        since_aux_q <= since_aux_q + SinceW'(1);
      end
    end
  end

  // Publish the due tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_count_q   <= '0;
      due_pending_q <= '0;
      due_q         <= '0;
    end else begin
      if (vout_req_q) begin
        due_count_q   <= DueLoad - DueW'(1);
        due_pending_q <= vout_tag_q;
      end else if (due_count_q != '0) begin
        due_count_q <= due_count_q - DueW'(1);
      end
      if (due_count_q == DueW'(1)) begin
        due_q.valid <= 1'b1;
        due_q.tag   <= due_pending_q;
      end
    end
  end

  assign vout_req_o   = vout_req_q;
  assign vout_tag_o   = vout_tag_q;
  assign point_o      = point_q;
  assign point_drop_o = point_drop_q;
  assign aux_req_o    = aux_req_q;
  assign aux_chan_o   = aux_chan_q;
  assign due_tag_o    = due_q;

  `QD_ASSERT(VoutSpacing_A, vout_req_q |-> (since_vout_q >= SinceW'(VoutReqSpacing)))
  `QD_ASSERT(AuxSpacing_A, aux_req_q |-> (since_aux_q >= SinceW'(AuxReqSpacing)))
  `QD_ASSERT(DueSingle_A, vout_req_q |-> (due_count_q == '0))
  `QD_ASSERT_KNOWN(VoutReqKnown_A, vout_req_o)
  `QD_ASSERT_KNOWN(AuxReqKnown_A, aux_req_o)

endmodule
