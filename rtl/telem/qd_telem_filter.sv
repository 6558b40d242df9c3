// Telemetry low-pass filter

`include "qd_assert.svh"

module qd_telem_filter
  import qd_pkg::*;
#(
    parameter int unsigned SampleW = 12,
    parameter bit          Signed  = 1'b0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [                   3:0] shift_i,
    input  logic                          valid_i,
    input  logic [           SampleW-1:0] sample_i,
    output logic [SampleW+TelemFracW-1:0] value_o
);

  localparam int unsigned StateW = SampleW + TelemFracW;
  localparam int unsigned CalcW = StateW + 1;
  localparam int unsigned SectionW = 8;
  localparam int unsigned NumSections = (CalcW + SectionW - 1) / SectionW;
  localparam int unsigned PadW = NumSections * SectionW;

  typedef logic [SectionW-1:0] section_t;

  logic                                           valid_q;
  logic                                           seeded_q;
  logic        [    SampleW-1:0]                  sample_q;
  logic        [            3:0]                  shift_q;
  section_t                                       low_q;
  logic                                           low_carry_q;
  section_t    [NumSections-1:1][1:0]             part_q;
  logic        [NumSections-1:1][1:0]             part_carry_q;
  logic        [  NumSections:1]                  carry;
  logic        [       PadW-1:0]                  state_pad;
  logic        [     StateW-1:0]                  state;
  logic signed [       PadW-1:0]                  state_ext;
  logic signed [       PadW-1:0]                  sample_ext;
  logic        [       PadW-1:0]                  seed;
  logic signed [       PadW-1:0]                  leak;
  logic signed [       PadW-1:0]                  scaled;
  logic        [       PadW-1:0]                  partial_sum;
  logic        [       PadW-1:0]                  partial_carry;
  logic        [     SectionW:0]                  low_sum;
  logic        [NumSections-1:1][1:0][SectionW:0] section_sum;
  logic                                           unused_top;
  logic signed [      CalcW-1:0]                  reference;

  // Register the sample with the shift of its clock. The load enable keeps
  // each filter's copy apart, so synthesis does not merge them into one
  // register with a high fanout.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      sample_q <= '0;
      shift_q  <= '0;
    end else begin
      valid_q <= valid_i;
      if (valid_i) begin
        sample_q <= sample_i;
        shift_q  <= shift_i;
      end
    end
  end

  // Assemble the state from its sections. The state register keeps every
  // section above the lowest for both incoming carries and picks one here,
  // so no carry has to cross a whole word within a clock.
  assign state_pad[SectionW-1:0] = low_q;
  assign carry[1] = low_carry_q;

  for (genvar s = 1; s < NumSections; s++) begin : gen_section
    assign state_pad[s*SectionW+:SectionW] = part_q[s][carry[s]];
    assign carry[s+1] = part_carry_q[s][carry[s]];
  end

  assign state = state_pad[StateW-1:0];
  assign unused_top = ^{carry[NumSections], state_pad[PadW-1:StateW]};

  // Widen with the sign of the channel
  assign state_ext = Signed ? PadW'($signed(state)) : PadW'(state);
  assign sample_ext = Signed ? PadW'($signed(
      {sample_q, {TelemFracW{1'b0}}}
  )) : PadW'({sample_q, {TelemFracW{1'b0}}});
  assign seed = PadW'({sample_q, {TelemFracW{1'b0}}});

  // Leak a fraction of the state and add the scaled sample
  assign leak = state_ext >>> shift_q;
  assign scaled = sample_ext >>> shift_q;

  // Reduce state + ~leak + 1 + scaled to two terms, the 1 in the free
  // lowest bit of the carries
  assign partial_sum = state_ext ^ ~leak ^ scaled;
  assign partial_carry = {
    (state_ext[PadW-2:0] & ~leak[PadW-2:0]) |
    (state_ext[PadW-2:0] & scaled[PadW-2:0]) |
    (~leak[PadW-2:0] & scaled[PadW-2:0]),
    1'b1
  };

  // Add the lowest section, and every other for both incoming carries
  assign low_sum = {1'b0, partial_sum[SectionW-1:0]} + {1'b0, partial_carry[SectionW-1:0]};

  always_comb begin
    for (int s = 1; s < NumSections; s++) begin
      for (int c = 0; c < 2; c++) begin
        section_sum[s][c] = {1'b0, partial_sum[s*SectionW+:SectionW]} +
            {1'b0, partial_carry[s*SectionW+:SectionW]} + (SectionW + 1)'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seeded_q     <= 1'b0;
      low_q        <= '0;
      low_carry_q  <= 1'b0;
      part_q       <= '0;
      part_carry_q <= '0;
    end else if (valid_q) begin
      seeded_q <= 1'b1;
      if (seeded_q) begin
        {low_carry_q, low_q} <= low_sum;
      end else begin
        low_carry_q <= 1'b0;
        low_q       <= seed[SectionW-1:0];
      end
      for (int s = 1; s < NumSections; s++) begin
        for (int c = 0; c < 2; c++) begin
          if (seeded_q) begin
            {part_carry_q[s][c], part_q[s][c]} <= section_sum[s][c];
          end else begin
            part_carry_q[s][c] <= 1'b0;
            part_q[s][c]       <= seed[s*SectionW+:SectionW];
          end
        end
      end
    end
  end

  assign value_o = state;

  // Check the sections against the plain sum
  assign reference = CalcW'(state_ext) - (CalcW'(state_ext) >>> shift_q) +
      (CalcW'(sample_ext) >>> shift_q);

  `QD_ASSERT_NEXT(SectionSum_A, valid_q && seeded_q, state == $past(reference[StateW-1:0]))

  // The state stays inside the sample range
  `QD_ASSERT_IMPL(NoOverflow_A, valid_q && seeded_q,
                  reference[CalcW-1] == (Signed ? reference[StateW-1] : 1'b0))
  `QD_ASSERT_KNOWN(ValidKnown_A, valid_i)

endmodule
