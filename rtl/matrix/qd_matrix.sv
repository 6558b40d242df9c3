// Current balancing matrix

`include "qd_assert.svh"

module qd_matrix
  import qd_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           rst_store_ni,
    input  cfg_matrix_t                    cfg_i,
    input  logic           [    TrimW-2:0] trim_limit_i,
    input  phase_timing_t  [NumPhases-1:0] timing_i,
    input  phase_mask_t                    active_i,
    input  phase_current_t [NumPhases-1:0] current_i,
    input  cluster_codes_t                 codes_i,
    input  bank_load_t                     load_i,
    input  logic                           reload_i,
    input  logic                           pause_i,
    input  store_rsp_t                     store_i,
    output store_req_t                     store_o,
    output trim_t          [NumPhases-1:0] trim_o,
    output logic                           ready_o,
    output phase_mask_t                    late_o
);

  localparam int unsigned SumW = IphCodeW + 1;

  // Average the current windows
  phase_mask_t                           fresh;
  logic        [NumPhases-1:0][SumW-1:0] sums;

  qd_matrix_window #(
      .SumW(SumW)
  ) u_window (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .current_i(current_i),
      .codes_i  (codes_i),
      .fresh_o  (fresh),
      .sums_o   (sums)
  );

  // Issue rows and keep the trims
  phase_mask_t                                   keep;
  logic                                          issue;
  logic           [PhaseIdxW-1:0]                issue_phase;
  logic           [NumPhases-1:0][     SumW-1:0] issue_sums;
  phase_mask_t                                   issue_mask;
  logic                                          issue_good;
  logic                                          rows_quiet;
  logic           [         15:0]                gain;
  matrix_integ_t  [NumPhases-1:0]                integ;
  matrix_row_t    [NumPhases-1:0]                last;
  matrix_coef_t   [NumPhases-1:0][NumPhases-1:0] bank;
  logic                                          bank_valid;
  phase_mask_t                                   bank_mask;
  logic                                          bank_busy;
  logic                                          bank_write;
  logic                                          bank_read;
  logic                                          row_done;
  logic           [PhaseIdxW-1:0]                row_done_phase;
  logic                                          row_write;
  phase_mask_t                                   row_write_mask;
  matrix_update_t [NumPhases-1:0]                row_update;
  matrix_row_t                                   row_result;

  qd_matrix_ctrl #(
      .SumW(SumW)
  ) u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (cfg_i.enable),
      .gain_i          (cfg_i.gain),
      .timing_i        (timing_i),
      .active_i        (active_i),
      .pause_i         (pause_i),
      .fresh_i         (fresh),
      .sums_i          (sums),
      .bank_valid_i    (bank_valid),
      .bank_mask_i     (bank_mask),
      .bank_busy_i     (bank_busy),
      .row_done_i      (row_done),
      .row_done_phase_i(row_done_phase),
      .row_write_i     (row_write),
      .row_write_mask_i(row_write_mask),
      .row_update_i    (row_update),
      .limit_i         (trim_limit_i),
      .row_result_i    (row_result),
      .keep_o          (keep),
      .issue_o         (issue),
      .issue_phase_o   (issue_phase),
      .issue_sums_o    (issue_sums),
      .issue_mask_o    (issue_mask),
      .issue_good_o    (issue_good),
      .rows_quiet_o    (rows_quiet),
      .gain_o          (gain),
      .integ_o         (integ),
      .last_o          (last),
      .trim_o          (trim_o),
      .late_o          (late_o)
  );

  // Working bank
  qd_matrix_bank u_bank (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rst_store_ni(rst_store_ni),
      .load_i      (load_i),
      .reload_i    (reload_i),
      .rows_quiet_i(rows_quiet),
      .store_i     (store_i),
      .store_o     (store_o),
      .bank_o      (bank),
      .bank_valid_o(bank_valid),
      .bank_mask_o (bank_mask),
      .busy_o      (bank_busy),
      .ready_o     (ready_o),
      .write_o     (bank_write)
  );

  // Row pipeline
  qd_matrix_row #(
      .SumW(SumW)
  ) u_row (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_i       (issue),
      .issue_phase_i (issue_phase),
      .issue_sums_i  (issue_sums),
      .issue_mask_i  (issue_mask),
      .issue_good_i  (issue_good),
      .keep_i        (keep),
      .bank_i        (bank),
      .gain_i        (gain),
      .shift_i       (cfg_i.gain_shift),
      .integ_i       (integ),
      .last_i        (last),
      .bank_read_o   (bank_read),
      .done_o        (row_done),
      .done_phase_o  (row_done_phase),
      .write_o       (row_write),
      .write_mask_o  (row_write_mask),
      .write_update_o(row_update),
      .write_row_o   (row_result)
  );

  // Check the bank and trims
  `QD_ASSERT(BankStillWhileRead_A, !(bank_read && bank_write))
  `QD_ASSERT_KNOWN(TrimKnown_A, {trim_o, late_o, ready_o})

  for (genvar k = 0; k < NumPhases; k++) begin : gen_trim_checks
    `QD_ASSERT_NEXT(TrimWithinLimit_A,
                    row_write && row_write_mask[k] && active_i[k] && cfg_i.enable, $signed(integ[k]
                    ) <= $signed({1'b0, $past(trim_limit_i), TrimFracW'(0)}) && $signed(integ[k]
                    ) >= -$signed({1'b0, $past(trim_limit_i), TrimFracW'(0)}))
  end

endmodule
