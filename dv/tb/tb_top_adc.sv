// ADC macro model

module tb_top_adc #(
    parameter string Name = "adc",
    parameter int unsigned Width = 12,
    parameter int unsigned Spacing = 96,
    parameter int Channel = 0
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  longint             cycle_i,
    input  logic               req_i,
    input  real                level_i,
    output logic   [Width-1:0] data_o,
    output logic               valid_o
);
  import tb_top_pkg::*;
  import "DPI-C" function int tb_plant_spike(input int channel);

  localparam int FullScale = (1 << Width) - 1;

  typedef struct {
    longint requested;
    longint returns;
    int     code;
    int     spike;
    bit     dropped;
  } conversion_t;

  // Settings
  int          latency = 12;
  int          latency_spread = 0;
  real         noise_lsb = 0.0;
  bit          stuck_en = 1'b0;
  int          stuck_code = 0;
  bit          spikes_on = 1'b1;
  int          override_code = -1;
  int          late_count = 0;
  int          late_extra = 0;
  int          late_spread = 0;
  int          drop_count = 0;
  int          late_permille = 0;
  int          drop_permille = 0;
  bit          spacing_fatal = 1'b1;

  // Valids with no request, driven in every free clock from stray_from to stray_to
  longint      stray_from = -1;
  longint      stray_to = -1;
  int          stray_code = 0;
  longint      strays = 0;

  // Statistics
  longint      requests = 0;
  longint      returned = 0;
  longint      dropped = 0;
  longint      late = 0;
  longint      spikes = 0;
  longint      spacing_errors = 0;
  longint      min_spacing = 0;
  longint      last_request = -1;
  longint      last_return = -1;

  conversion_t pending              [$];

  // Inject late or dropped conversions on the next requests
  function automatic void inject_late(int count, int extra);
    late_count = count;
    late_extra = extra;
  endfunction

  function automatic void inject_drop(int count);
    drop_count = count;
  endfunction

  // Clear injections and statistics
  function automatic void clear();
    stuck_en = 1'b0;
    late_count = 0;
    drop_count = 0;
    late_permille = 0;
    drop_permille = 0;
    requests = 0;
    returned = 0;
    dropped = 0;
    late = 0;
    spikes = 0;
    spacing_errors = 0;
    min_spacing = 0;
    stray_from = -1;
    stray_to = -1;
    strays = 0;
  endfunction

  // Forget the request history, as across a reset of the block
  function automatic void forget();
    last_request = -1;
  endfunction

  // Start a conversion
  function automatic void start(longint now);
    conversion_t conversion;
    int          delay;
    if (last_request >= 0 && now - last_request < longint'(Spacing)) begin
      spacing_errors++;
      if (spacing_fatal)
        error($sformatf(
              "%s request at clock %0d only %0d clocks after the last (limit %0d)",
              Name,
              now,
              now - last_request,
              Spacing
              ));
    end
    if (last_request >= 0 && (min_spacing == 0 || now - last_request < min_spacing))
      min_spacing = now - last_request;
    last_request = now;
    requests++;

    conversion.requested = now;
    conversion.code = stuck_en ? stuck_code : quantize(level_i + normal(noise_lsb), 0, FullScale);
    if (override_code >= 0) begin
      conversion.code = override_code;
      override_code   = -1;
    end
    conversion.spike = spikes_on ? tb_plant_spike(Channel) : -1;
    conversion.dropped = 1'b0;
    delay = latency + $urandom_range(latency_spread, 0);
    if (drop_count > 0 || (drop_permille > 0 && $urandom_range(999, 0) < drop_permille)) begin
      if (drop_count > 0) drop_count--;
      conversion.dropped = 1'b1;
      dropped++;
    end else if (late_count > 0 || (late_permille > 0 && $urandom_range(
            999, 0
        ) < late_permille)) begin
      if (late_count > 0) late_count--;
      delay = latency + late_extra + $urandom_range(late_spread, 0);
      late++;
    end
    // The valid is high in clock now + delay
    conversion.returns = now + longint'(delay);
    if (conversion.returns <= last_return) conversion.returns = last_return + 1;
    if (!conversion.dropped) last_return = conversion.returns;
    pending.push_back(conversion);
  endfunction

  // Convert, disturb and return in request order
  always @(posedge clk_i) begin
    valid_o <= 1'b0;
    data_o  <= Width'($urandom);
    if (req_i === 1'b1 && rst_ni) start(cycle_i);
    while (pending.size() > 0 && pending[0].dropped) pending.pop_front();
    if (pending.size() > 0 && pending[0].returns == cycle_i + 1) begin
      if (pending[0].spike >= 0) spikes++;
      data_o  <= Width'(pending[0].spike >= 0 ? pending[0].spike : pending[0].code);
      valid_o <= 1'b1;
      returned++;
      void'(pending.pop_front());
    end else if (stray_from >= 0 && cycle_i + 1 >= stray_from && cycle_i + 1 <= stray_to) begin
      data_o  <= Width'(stray_code);
      valid_o <= 1'b1;
      strays++;
    end
  end

  initial begin
    data_o  = Width'($urandom);
    valid_o = 1'b0;
  end

endmodule
