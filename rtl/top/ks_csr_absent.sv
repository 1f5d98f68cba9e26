module ks_csr_absent
  import ks_pkg::*;
(
  input  logic     i_clk,
  input  logic     i_rst_n,
  input  csr_req_t i_csr_req,
  output csr_rsp_t o_csr_rsp
);

  logic [3:0] region;
  logic       absent;
  logic       ack_r;

  logic       request_unused;

  assign region = i_csr_req.addr[CSR_ADDR_W-1 -: 4];
  assign request_unused = ^{i_csr_req.write, i_csr_req.addr[CSR_ADDR_W-5:0], i_csr_req.wdata};

  always_comb begin
    case (region)
      REGION_FRONT, REGION_CODE, REGION_MAPPER, REGION_SEQ, REGION_CALIB, REGION_DATAPATH:
      absent = 1'b0;
      default: absent = 1'b1;
    endcase
  end

  // one acknowledge per request, the front end drops valid after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r <= 1'b0;
    end else begin
      ack_r <= i_csr_req.valid && absent && !ack_r;
    end
  end

  assign o_csr_rsp.ack = ack_r;
  assign o_csr_rsp.error = ack_r;
  assign o_csr_rsp.rdata = '0;

`ifndef SYNTHESIS
  ack_follows_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r |-> $past(i_csr_req.valid && absent));
`endif

endmodule
