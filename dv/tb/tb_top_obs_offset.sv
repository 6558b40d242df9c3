// Offset optimizer observer

package tb_top_phase_pkg;
  import qd_pkg::*;

  int          offset_observers = 0;
  offset_t     offset_seen     [NumPhases];
  phase_mask_t offset_active = '0;
  logic        offset_ready = 1'b0;
  longint      offset_changes = 0;

  int          matrix_observers = 0;
  trim_t       matrix_trim     [NumPhases];
  int          matrix_limit = 2048;
  longint      matrix_steps = 0;
  longint      matrix_late = 0;
  real         matrix_step_worst = 0.0;
  real         matrix_drift    [NumPhases];
endpackage

module tb_top_obs_offset
  import qd_pkg::*;
  import tb_top_phase_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input phase_mask_t                   active_i,
    input offset_t     [NumPhases-1:0]   offset_o,
    input logic                          ready_o
);
  // Publish the offsets in use and count their changes
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int k = 0; k < NumPhases; k++) begin
        if (offset_seen[k] != offset_o[k]) offset_changes++;
        offset_seen[k] = offset_o[k];
      end
      offset_active = active_i;
      offset_ready  = ready_o;
    end
  end

  initial offset_observers++;

endmodule
