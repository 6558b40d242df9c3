// Auxiliary conversion responses

`include "qd_assert.svh"

module qd_sample_aux
  import qd_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic        [7:0] inv_late_i,
    input  logic        [7:0] rail_run_i,
    input  logic              req_i,
    input  aux_chan_e         chan_i,
    input  logic              own_i,
    input  logic              inv_recent_i,
    input  logic              inv_rise_i,
    input  aux_code_t         aux_data_i,
    input  logic              aux_valid_i,
    output aux_sample_t       sample_o,
    output logic              reject_o,
    output logic              missing_o,
    output logic              stuck_o
);

  localparam int unsigned CountW = 8;
  localparam int unsigned NumChans = 2;
  localparam logic [AuxCodeW-1:0] CodeMax = '1;

  logic                                   take;
  logic                                   lost;
  logic                                   tainted;
  logic                                   busy;
  logic                                   chan_tag;

  aux_sample_t                            sample_1q;
  logic                                   lost_1q;
  aux_sample_t                            sample_q;
  logic                                   reject_q;
  logic                                   missing_q;
  logic        [NumChans-1:0][CountW-1:0] rail_count_q;
  logic        [NumChans-1:0]             rail_flag_q;

  // Track the outstanding request
  qd_sample_track #(
      .TrackTagW(1)
  ) u_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .inv_late_i  (inv_late_i),
      .req_i       (req_i),
      .tag_i       (chan_i),
      .own_i       (own_i),
      .inv_recent_i(inv_recent_i),
      .inv_rise_i  (inv_rise_i),
      .data_valid_i(aux_valid_i),
      .busy_o      (busy),
      .tag_o       (chan_tag),
      .take_o      (take),
      .lost_o      (lost),
      .tainted_o   (tainted)
  );

  // Register the sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_1q <= '0;
      lost_1q   <= 1'b0;
    end else begin
      sample_1q <= '{
          valid: take,
          chan: aux_chan_e'(chan_tag),
          code: take ? aux_data_i : '0,
          tainted: take && tainted
      };
      lost_1q <= lost;
    end
  end

  // Count rail codes per channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q     <= '0;
      reject_q     <= 1'b0;
      missing_q    <= 1'b0;
      rail_count_q <= '0;
      rail_flag_q  <= '0;
    end else begin
      sample_q  <= sample_1q;
      reject_q  <= sample_1q.valid && sample_1q.tainted;
      missing_q <= lost_1q;
      if (sample_1q.valid && !sample_1q.tainted) begin
        if ((sample_1q.code == '0) || (sample_1q.code == CodeMax)) begin
          if (rail_count_q[sample_1q.chan] != '1) begin
            rail_count_q[sample_1q.chan] <= rail_count_q[sample_1q.chan] + CountW'(1);
          end
          rail_flag_q[sample_1q.chan] <= (rail_run_i != '0) &&
              ((rail_count_q[sample_1q.chan] + 9'd1) >= {1'b0, rail_run_i});
        end else begin
          rail_count_q[sample_1q.chan] <= '0;
          rail_flag_q[sample_1q.chan]  <= 1'b0;
        end
      end
    end
  end

  assign sample_o  = sample_q;
  assign reject_o  = reject_q;
  assign missing_o = missing_q;
  assign stuck_o   = |rail_flag_q;

  `QD_ASSERT(SingleOutstanding_A, req_i |-> !busy)
  `QD_ASSERT_KNOWN(SampleValidKnown_A, sample_o.valid)

endmodule
