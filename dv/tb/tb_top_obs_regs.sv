// Register block observer

module tb_top_obs_regs
  import qd_pkg::*;
  import tb_top_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input timebase_t    timebase_i,
    input qd_cfg_t      cfg_o,
    input logic         cfg_commit_o,
    input logic         crc_error_o,
    input logic         pgood_i,
    input logic         fault_i,
    input seq_state_e   seq_state_i,
    input phase_mask_t  active_mask_i,
    input phase_mask_t  allowed_mask_i,
    input fault_event_t fault_event_i
);
  // Publish the master starts, copies and the active set
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (timebase_i.master_start) begin
        regs_master_start_at = cycle;
        regs_master_starts++;
      end
      if (cfg_commit_o) begin
        regs_commit_at = cycle;
        regs_commits++;
      end
      regs_crc_error = crc_error_o;
      regs_seq_state = seq_state_i;
      regs_fault_in = fault_i;
      regs_pgood_in = pgood_i;
      regs_allowed = allowed_mask_i;
      regs_active = active_mask_i;
      if (fault_event_i.valid === 1'b1)
        fault_events.push_back('{cycle, fault_event_i.code, int'(fault_event_i.phase),
                               fault_event_i.response,
                               regs_master_starts - longint'(timebase_i.master_start)});
      regs_cfg = cfg_o;
    end
  end

  // Pass a requested flip of an active word to the block's hook
  always @(negedge clk_i) begin
    if (corrupt_pending) begin
      corrupt_pending = 1'b0;
`ifdef QD_TB_HOOKS
      qd_regs.tb_corrupt_active(corrupt_word, corrupt_flip);
`else
      error("the CRC hook needs QD_TB_HOOKS");
`endif
    end
  end

  initial regs_observers++;

endmodule
