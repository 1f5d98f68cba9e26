module ks_front_csr
  import ks_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_csr_awvalid,
    output logic                        o_csr_awready,
    input  logic     [  CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic                        i_csr_wvalid,
    output logic                        o_csr_wready,
    input  logic     [  CSR_DATA_W-1:0] i_csr_wdata,
    input  logic     [CSR_DATA_W/8-1:0] i_csr_wstrb,
    output logic                        o_csr_bvalid,
    input  logic                        i_csr_bready,
    output logic     [             1:0] o_csr_bresp,
    input  logic                        i_csr_arvalid,
    output logic                        o_csr_arready,
    input  logic     [  CSR_ADDR_W-1:0] i_csr_araddr,
    output logic                        o_csr_rvalid,
    input  logic                        i_csr_rready,
    output logic     [  CSR_DATA_W-1:0] o_csr_rdata,
    output logic     [             1:0] o_csr_rresp,
    output csr_req_t                    o_csr_req,
    input  csr_rsp_t                    i_csr_rsp,
    output logic                        o_local_valid,
    output logic                        o_local_write,
    output logic     [             9:0] o_local_addr,
    output logic     [  CSR_DATA_W-1:0] o_local_wdata,
    input  logic     [  CSR_DATA_W-1:0] i_local_rdata,
    input  logic                        i_local_error
);

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  typedef enum logic [1:0] {
    IDLE,
    FORWARD,
    RESPOND
  } state_e;

  state_e                      state_r;
  state_e                      state_nxt;
  logic                        aw_valid_r;
  logic     [  CSR_ADDR_W-1:0] aw_addr_r;
  logic                        w_valid_r;
  logic     [  CSR_DATA_W-1:0] w_data_r;
  logic                        ar_valid_r;
  logic     [  CSR_ADDR_W-1:0] ar_addr_r;
  logic                        write_first_r;
  logic                        write_r;
  logic                        req_valid_r;
  logic     [  CSR_ADDR_W-1:0] req_addr_r;
  logic                        resp_error_r;
  logic     [  CSR_DATA_W-1:0] resp_data_r;
  logic                        write_ready;
  logic                        start_write;
  logic                        start_read;
  logic                        start;
  logic     [  CSR_ADDR_W-1:0] start_addr;
  logic                        done;
  csr_req_t                    request;
  logic                        request_local;
  csr_rsp_t                    local_rsp;
  csr_rsp_t                    response;

  // Byte strobes are not used. Every register is written as a whole word, and the register bus
  // carries no strobes.
  logic     [CSR_DATA_W/8-1:0] wstrb_unused;
  assign wstrb_unused = i_csr_wstrb;

  assign o_csr_awready = !aw_valid_r && i_rst_n;
  assign o_csr_wready = !w_valid_r && i_rst_n;
  assign o_csr_arready = !ar_valid_r && i_rst_n;

  // one access at a time, reads and writes taking turns
  assign write_ready = aw_valid_r && w_valid_r;
  assign start_write = state_r == IDLE && write_ready && (write_first_r || !ar_valid_r);
  assign start_read = state_r == IDLE && ar_valid_r && !start_write;
  assign start = start_write || start_read;
  assign start_addr = start_write ? aw_addr_r : ar_addr_r;

  // Every access goes out as a request of the register bus. The front end's own region is
  // answered by the slave here and never leaves the unit.
  assign request = '{valid: req_valid_r, write: write_r, addr: req_addr_r, wdata: w_data_r};
  assign request_local = req_addr_r[CSR_ADDR_W-1-:4] == REGION_FRONT;

  ks_csr_slave local_slave (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_csr_req (request),
      .o_csr_rsp (local_rsp),
      .i_selected(request_local),
      .i_ready   (1'b1),
      .o_access  (o_local_valid),
      .i_respond (o_local_valid),
      .i_error   (i_local_error),
      .i_rdata   (i_local_rdata)
  );

  assign o_local_write = write_r;
  assign o_local_addr = req_addr_r[11:2];
  assign o_local_wdata = w_data_r;

  assign o_csr_req.valid = req_valid_r && !request_local && i_rst_n;
  assign o_csr_req.write = write_r;
  assign o_csr_req.addr = req_addr_r;
  assign o_csr_req.wdata = w_data_r;

  assign response = i_csr_rsp | local_rsp;

  assign o_csr_bvalid = state_r == RESPOND && write_r && i_rst_n;
  assign o_csr_bresp = resp_error_r ? RESP_SLVERR : RESP_OKAY;
  assign o_csr_rvalid = state_r == RESPOND && !write_r && i_rst_n;
  assign o_csr_rresp = resp_error_r ? RESP_SLVERR : RESP_OKAY;
  assign o_csr_rdata = resp_data_r;

  assign done = write_r ? o_csr_bvalid && i_csr_bready : o_csr_rvalid && i_csr_rready;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      IDLE: if (start) state_nxt = FORWARD;
      FORWARD: if (response.ack) state_nxt = RESPOND;
      RESPOND: if (done) state_nxt = IDLE;
      default: state_nxt = IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= IDLE;
      aw_valid_r    <= 1'b0;
      w_valid_r     <= 1'b0;
      ar_valid_r    <= 1'b0;
      write_first_r <= 1'b0;
      write_r       <= 1'b0;
      req_valid_r   <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (i_csr_awvalid && o_csr_awready) aw_valid_r <= 1'b1;
      else if (done && write_r) aw_valid_r <= 1'b0;
      if (i_csr_wvalid && o_csr_wready) w_valid_r <= 1'b1;
      else if (done && write_r) w_valid_r <= 1'b0;
      if (i_csr_arvalid && o_csr_arready) ar_valid_r <= 1'b1;
      else if (done && !write_r) ar_valid_r <= 1'b0;
      if (start) begin
        write_first_r <= !start_write;
        write_r       <= start_write;
      end
      if (start) req_valid_r <= 1'b1;
      else if (response.ack) req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_csr_awvalid && o_csr_awready) aw_addr_r <= i_csr_awaddr;
    if (i_csr_wvalid && o_csr_wready) w_data_r <= i_csr_wdata;
    if (i_csr_arvalid && o_csr_arready) ar_addr_r <= i_csr_araddr;
    if (start) req_addr_r <= start_addr;
    if (state_r == FORWARD && response.ack) begin
      resp_error_r <= response.error;
      resp_data_r  <= write_r || response.error ? '0 : response.rdata;
    end
  end

`ifndef SYNTHESIS
  a_ack_only_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_csr_rsp.ack |-> state_r == FORWARD);
  // A read carries no data, and the write data register takes a beat while a read waits, so the
  // data is held only for a write.
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_csr_req.valid && !i_csr_rsp.ack |=> o_csr_req.valid
      && $stable(
      {o_csr_req.write, o_csr_req.addr}
  ) && (!o_csr_req.write || $stable(
      o_csr_req.wdata
  )));
  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_csr_bvalid && !i_csr_bready |=> o_csr_bvalid && $stable(
      o_csr_bresp
  ));
  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_csr_rvalid && !i_csr_rready |=> o_csr_rvalid && $stable(
      {o_csr_rdata, o_csr_rresp}
  ));
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_csr_awready && !o_csr_wready && !o_csr_arready && !o_csr_bvalid
      && !o_csr_rvalid && !o_csr_req.valid);
`endif

endmodule
