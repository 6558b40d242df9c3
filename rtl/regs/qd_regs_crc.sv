// Configuration CRC engine

`include "qd_assert.svh"

module qd_regs_crc
  import qd_regs_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [RegW-1:0] word_i    [CfgWords],
    input  logic [RegW-1:0] expect_i,
    input  logic            enable_i,
    input  logic            restart_i,
    input  logic            pending_i,
    output logic [RegW-1:0] value_o,
    output logic            error_o,
    output logic            mismatch_o
);

  localparam logic [CfgIdxW-1:0] LastWord = CfgIdxW'(CfgWords - 1);

  logic [CfgIdxW-1:0] index_q;
  logic [   RegW-1:0] word_q;
  logic               word_valid_q;
  logic               word_first_q;
  logic               word_last_q;
  logic [   RegW-1:0] crc_q;
  logic               done_q;
  logic [   RegW-1:0] result;
  logic               compare;
  logic               mismatch;
  logic [   RegW-1:0] value_q;
  logic               error_q;

  // Fetch one active word per clock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q      <= '0;
      word_q       <= '0;
      word_valid_q <= 1'b0;
      word_first_q <= 1'b0;
      word_last_q  <= 1'b0;
    end else if (restart_i) begin
      index_q      <= '0;
      word_valid_q <= 1'b0;
    end else begin
      index_q      <= (index_q == LastWord) ? '0 : index_q + 1'b1;
      word_q       <= word_i[index_q];
      word_valid_q <= 1'b1;
      word_first_q <= (index_q == '0);
      word_last_q  <= (index_q == LastWord);
    end
  end

  // Absorb the word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q  <= CrcInit;
      done_q <= 1'b0;
    end else if (restart_i) begin
      done_q <= 1'b0;
    end else begin
      if (word_valid_q) begin
        crc_q <= crc32_word(word_first_q ? CrcInit : crc_q, word_q);
      end
      done_q <= word_valid_q && word_last_q;
    end
  end

  // Finish and compare
  assign result   = ~crc_q;
  assign compare  = !pending_i;
  assign mismatch = enable_i && (result != expect_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= '0;
      error_q <= 1'b0;
    end else if (done_q && !restart_i) begin
      value_q <= result;
      if (compare) begin
        error_q <= mismatch;
      end
    end
  end

  assign value_o    = value_q;
  assign error_o    = error_q;
  assign mismatch_o = done_q && !restart_i && compare && mismatch;

  `QD_ASSERT(IndexInRange_A, 32'(index_q) < CfgWords)
  `QD_ASSERT_IMPL(DoneAfterLast_A, done_q, $past(word_last_q))
  `QD_ASSERT_KNOWN(ErrorKnown_A, error_q)

endmodule
