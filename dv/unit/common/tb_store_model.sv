// Bank store behind a load port

module tb_store_model
  import qd_pkg::*;
#(
    parameter int unsigned Words = MatrixWords,
    parameter bit WriteAllowed = 1'b0
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  store_req_t req_i,
    output store_rsp_t rsp_o,
    output logic       burst_over_o,
    output logic       addr_over_o,
    output logic       write_refused_o,
    output int         writes_o
);

  logic [StoreWordW-1:0] mem          [Words];
  logic                  answer_valid;
  logic [StoreWordW-1:0] answer_data;
  int                    burst = 0;

  // Flag the request of this clock against the load-port rules
  assign burst_over_o    = req_i.valid && burst + 1 > int'(StoreBurstMax);
  assign addr_over_o     = req_i.valid && int'(req_i.addr) >= int'(Words);
  assign write_refused_o = req_i.valid && req_i.write && !WriteAllowed;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid <= 1'b0;
      rsp_o        <= '0;
      burst = 0;
    end else begin
      // Return the read of the clock before, two clocks after its request
      rsp_o.valid  <= answer_valid;
      rsp_o.data   <= answer_valid ? answer_data : StoreWordW'($urandom);
      answer_valid <= 1'b0;

      if (req_i.valid) begin
        burst++;
        if (req_i.write) begin
          if (int'(req_i.addr) < int'(Words)) mem[int'(req_i.addr)] = req_i.wdata;
          writes_o++;
        end else begin
          answer_valid <= 1'b1;
          answer_data  <= mem[int'(req_i.addr)%int'(Words)];
        end
      end else begin
        burst = 0;
      end
    end
  end

  initial writes_o = 0;

endmodule
