module ks_host_master
  import ks_pkg::*;
#(
    parameter int WRITE_OUTSTANDING = 8,
    parameter int ORDER_DEPTH = 4
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_rd_addr_valid,
    output logic                           o_rd_addr_ready,
    input  axi_addr_t                      i_rd_addr,
    output logic                           o_rd_data_valid,
    input  logic                           i_rd_data_ready,
    output axi_rdata_t                     o_rd_data,
    input  logic                           i_wr0_addr_valid,
    output logic                           o_wr0_addr_ready,
    input  axi_addr_t                      i_wr0_addr,
    input  logic                           i_wr0_data_valid,
    output logic                           o_wr0_data_ready,
    input  axi_wdata_t                     i_wr0_data,
    output logic                           o_wr0_resp_valid,
    input  logic                           i_wr0_resp_ready,
    output logic       [              1:0] o_wr0_resp,
    input  logic                           i_wr1_addr_valid,
    output logic                           o_wr1_addr_ready,
    input  axi_addr_t                      i_wr1_addr,
    input  logic                           i_wr1_data_valid,
    output logic                           o_wr1_data_ready,
    input  axi_wdata_t                     i_wr1_data,
    output logic                           o_wr1_resp_valid,
    input  logic                           i_wr1_resp_ready,
    output logic       [              1:0] o_wr1_resp,
    output logic                           o_m_awvalid,
    input  logic                           i_m_awready,
    output logic       [    HOST_ID_W-1:0] o_m_awid,
    output logic       [       ADDR_W-1:0] o_m_awaddr,
    output logic       [              7:0] o_m_awlen,
    output logic       [              2:0] o_m_awsize,
    output logic       [              1:0] o_m_awburst,
    output logic                           o_m_wvalid,
    input  logic                           i_m_wready,
    output logic       [  HOST_DATA_W-1:0] o_m_wdata,
    output logic       [HOST_DATA_W/8-1:0] o_m_wstrb,
    output logic                           o_m_wlast,
    input  logic                           i_m_bvalid,
    output logic                           o_m_bready,
    input  logic       [    HOST_ID_W-1:0] i_m_bid,
    input  logic       [              1:0] i_m_bresp,
    output logic                           o_m_arvalid,
    input  logic                           i_m_arready,
    output logic       [    HOST_ID_W-1:0] o_m_arid,
    output logic       [       ADDR_W-1:0] o_m_araddr,
    output logic       [              7:0] o_m_arlen,
    output logic       [              2:0] o_m_arsize,
    output logic       [              1:0] o_m_arburst,
    input  logic                           i_m_rvalid,
    output logic                           o_m_rready,
    input  logic       [    HOST_ID_W-1:0] i_m_rid,
    input  logic       [  HOST_DATA_W-1:0] i_m_rdata,
    input  logic       [              1:0] i_m_rresp,
    input  logic                           i_m_rlast
);

  localparam int CLIENTS = 2;
  localparam int CLIENT_W = 1;
  localparam int STRB_W = HOST_DATA_W / 8;
  localparam int BURST_MAX = 16;
  localparam int BEAT_BYTES = HOST_DATA_W / 8;
  localparam int PAGE_BYTES = 4096;
  localparam int OUTSTANDING_W = $clog2(WRITE_OUTSTANDING + 1);
  localparam logic [2:0] SIZE_BEAT = 3'($clog2(BEAT_BYTES));
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [HOST_ID_W-1:0] READ_ID = HOST_ID_W'(0);
  localparam logic [HOST_ID_W-1:0] WRITE_ID_BASE = HOST_ID_W'(1);
  localparam logic [HOST_ID_W-1:0] WRITE_ID_END = HOST_ID_W'(1 + CLIENTS);
  localparam logic [7:0] LEN_LIMIT = 8'(BURST_MAX);

  typedef struct packed {
    logic [HOST_ID_W-1:0] id;
    addr_t                addr;
    logic [7:0]           len;
  } request_t;

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic [7:0]          len;
  } order_t;

  typedef struct packed {
    logic [HOST_DATA_W-1:0] data;
    logic [STRB_W-1:0]      strb;
    logic                   last;
  } beat_t;

  // client channels as arrays
  logic       [CLIENTS-1:0]      wr_addr_valid;
  logic       [CLIENTS-1:0]      wr_addr_ready;
  axi_addr_t  [CLIENTS-1:0]      wr_addr;
  logic       [CLIENTS-1:0]      wr_data_valid;
  logic       [CLIENTS-1:0]      wr_data_ready;
  axi_wdata_t [CLIENTS-1:0]      wr_data;
  logic       [CLIENTS-1:0]      wr_resp_valid;
  logic       [CLIENTS-1:0]      wr_resp_ready;
  logic       [CLIENTS-1:0][1:0] wr_resp;

  assign wr_addr_valid[0] = i_wr0_addr_valid;
  assign wr_addr_valid[1] = i_wr1_addr_valid;
  assign wr_addr[0] = i_wr0_addr;
  assign wr_addr[1] = i_wr1_addr;
  assign wr_data_valid[0] = i_wr0_data_valid;
  assign wr_data_valid[1] = i_wr1_data_valid;
  assign wr_data[0] = i_wr0_data;
  assign wr_data[1] = i_wr1_data;
  assign wr_resp_ready[0] = i_wr0_resp_ready;
  assign wr_resp_ready[1] = i_wr1_resp_ready;
  assign o_wr0_addr_ready = wr_addr_ready[0];
  assign o_wr1_addr_ready = wr_addr_ready[1];
  assign o_wr0_data_ready = wr_data_ready[0];
  assign o_wr1_data_ready = wr_data_ready[1];
  assign o_wr0_resp_valid = wr_resp_valid[0];
  assign o_wr1_resp_valid = wr_resp_valid[1];
  assign o_wr0_resp = wr_resp[0];
  assign o_wr1_resp = wr_resp[1];

  // read address
  request_t ar_in;
  request_t ar_out;

  assign ar_in = '{id: READ_ID, addr: i_rd_addr.addr, len: i_rd_addr.len};

  ks_skid #(
      .WIDTH($bits(request_t))
  ) ar_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rd_addr_valid),
      .o_ready(o_rd_addr_ready),
      .i_data (ar_in),
      .o_valid(o_m_arvalid),
      .i_ready(i_m_arready),
      .o_data (ar_out)
  );

  assign o_m_arid    = ar_out.id;
  assign o_m_araddr  = ar_out.addr;
  assign o_m_arlen   = ar_out.len;
  assign o_m_arsize  = SIZE_BEAT;
  assign o_m_arburst = BURST_INCR;

  // read data, never stalled
  logic       r_valid_r;
  axi_rdata_t r_data_r;

  assign o_m_rready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) r_valid_r <= 1'b0;
    else r_valid_r <= i_m_rvalid;
  end

  always_ff @(posedge i_clk) begin
    if (i_m_rvalid) r_data_r <= '{data: i_m_rdata, resp: i_m_rresp, last: i_m_rlast};
  end

  assign o_rd_data_valid = r_valid_r && i_rst_n;
  assign o_rd_data = r_data_r;

  // write address arbitration
  logic     [      CLIENTS-1:0] aw_request;
  logic     [      CLIENTS-1:0] aw_grant;
  logic     [     CLIENT_W-1:0] aw_grant_index;
  logic                         aw_grant_valid;
  logic                         aw_slice_ready;
  logic                         order_push_ready;
  logic                         aw_fire;
  request_t                     aw_in;
  request_t                     aw_out;
  logic     [OUTSTANDING_W-1:0] outstanding_r    [CLIENTS];

  for (genvar c = 0; c < CLIENTS; c++) begin : g_request
    assign aw_request[c] = wr_addr_valid[c] && outstanding_r[c] != OUTSTANDING_W'(WRITE_OUTSTANDING);
    assign wr_addr_ready[c] = aw_grant[c] && aw_slice_ready && order_push_ready;
  end

  ks_rr_arb #(
      .N(CLIENTS)
  ) aw_arbiter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (aw_request),
      .i_advance    (aw_fire),
      .o_grant      (aw_grant),
      .o_grant_index(aw_grant_index),
      .o_grant_valid(aw_grant_valid)
  );

  assign aw_fire = aw_grant_valid && aw_slice_ready && order_push_ready;
  assign aw_in = '{
          id: WRITE_ID_BASE + HOST_ID_W'(aw_grant_index),
          addr: wr_addr[aw_grant_index].addr,
          len: wr_addr[aw_grant_index].len
      };

  ks_skid #(
      .WIDTH($bits(request_t))
  ) aw_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_fire),
      .o_ready(aw_slice_ready),
      .i_data (aw_in),
      .o_valid(o_m_awvalid),
      .i_ready(i_m_awready),
      .o_data (aw_out)
  );

  assign o_m_awid    = aw_out.id;
  assign o_m_awaddr  = aw_out.addr;
  assign o_m_awlen   = aw_out.len;
  assign o_m_awsize  = SIZE_BEAT;
  assign o_m_awburst = BURST_INCR;

  // Write data follows the granted order. The order is queued when a burst is granted, not when
  // the slave takes its address, so data can flow to a slave that waits for data first.
  order_t                             order_in;
  logic                               order_valid;
  logic   [$clog2(ORDER_DEPTH+1)-1:0] order_count_unused;
  logic                               order_full_unused;
  logic                               order_empty_unused;
  logic                               order_pop;
  order_t                             order_head;
  logic   [                      7:0] beat_r;
  logic                               beat_last;
  logic                               w_in_valid;
  logic                               w_slice_ready;
  beat_t                              w_in;
  beat_t                              w_out;

  ks_fifo #(
      .WIDTH  ($bits(order_t)),
      .DEPTH  (ORDER_DEPTH),
      .USE_RAM(1'b0)
  ) order_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(aw_fire),
      .o_push_ready(order_push_ready),
      .i_push_data (order_in),
      .o_pop_valid (order_valid),
      .i_pop_ready (order_pop),
      .o_pop_data  (order_head),
      .o_count     (order_count_unused),
      .o_full      (order_full_unused),
      .o_empty     (order_empty_unused)
  );

  assign order_in = '{client: aw_grant_index, len: wr_addr[aw_grant_index].len};
  assign beat_last = beat_r == order_head.len;
  assign w_in_valid = order_valid && wr_data_valid[order_head.client] && w_slice_ready;
  assign order_pop = w_in_valid && beat_last;
  assign w_in = '{
          data: wr_data[order_head.client].data,
          strb: wr_data[order_head.client].strb,
          last: beat_last
      };

  for (genvar c = 0; c < CLIENTS; c++) begin : g_data_ready
    assign wr_data_ready[c] = order_valid && order_head.client == CLIENT_W'(c) && w_slice_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) beat_r <= '0;
    else if (w_in_valid) beat_r <= beat_last ? '0 : beat_r + 1'b1;
  end

  ks_skid #(
      .WIDTH($bits(beat_t))
  ) w_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_in_valid),
      .o_ready(w_slice_ready),
      .i_data (w_in),
      .o_valid(o_m_wvalid),
      .i_ready(i_m_wready),
      .o_data (w_out)
  );

  assign o_m_wdata = w_out.data;
  assign o_m_wstrb = w_out.strb;
  assign o_m_wlast = w_out.last;

  // Write responses are queued per client, and a client has at most WRITE_OUTSTANDING bursts
  // between grant and response, so o_m_bready can stay high.
  logic [CLIENT_W-1:0] b_client;
  logic                b_known;

  assign o_m_bready = i_rst_n;
  assign b_client = CLIENT_W'(i_m_bid - WRITE_ID_BASE);
  assign b_known = i_m_bid >= WRITE_ID_BASE && i_m_bid < WRITE_ID_END;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_response
    logic b_push;
    logic b_pop;
    logic b_push_ready_unused;
    logic [OUTSTANDING_W-1:0] b_count_unused;
    logic b_full;
    logic b_empty_unused;

    assign b_push = i_m_bvalid && o_m_bready && b_known && b_client == CLIENT_W'(c);
    assign b_pop  = wr_resp_valid[c] && wr_resp_ready[c];

    ks_fifo #(
        .WIDTH  (2),
        .DEPTH  (WRITE_OUTSTANDING),
        .USE_RAM(1'b0)
    ) response_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(b_push),
        .o_push_ready(b_push_ready_unused),
        .i_push_data (i_m_bresp),
        .o_pop_valid (wr_resp_valid[c]),
        .i_pop_ready (wr_resp_ready[c]),
        .o_pop_data  (wr_resp[c]),
        .o_count     (b_count_unused),
        .o_full      (b_full),
        .o_empty     (b_empty_unused)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        outstanding_r[c] <= '0;
      end else begin
        outstanding_r[c] <= outstanding_r[c] + OUTSTANDING_W'(aw_fire && aw_grant[c])
            - OUTSTANDING_W'(b_pop);
      end
    end
  end

`ifndef SYNTHESIS
  function automatic bit fits_page(input axi_addr_t request);
    return request.len < LEN_LIMIT && request.addr[$clog2(BEAT_BYTES)-1:0] == '0 && int'(
        request.addr[$clog2(PAGE_BYTES)-1:0]) + (int'(request.len) + 1) * BEAT_BYTES <= PAGE_BYTES;
  endfunction

  a_read_request_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_addr_valid |-> fits_page(
      i_rd_addr
  ));
  a_read_request_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_addr_valid && !o_rd_addr_ready |=> i_rd_addr_valid && $stable(
      i_rd_addr
  ));
  a_read_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_rvalid |-> i_m_rid == READ_ID);
  a_read_client_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_data_valid |-> i_rd_data_ready);
  a_response_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_bvalid |-> b_known);

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client_checks
    a_write_request_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_addr_valid[c] |-> fits_page(
        wr_addr[c]
    ));
    a_write_request_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_addr_valid[c] && !wr_addr_ready[c] |=> wr_addr_valid[c] && $stable(
        wr_addr[c]
    ));
    a_write_data_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_data_valid[c] && !wr_data_ready[c] |=> wr_data_valid[c] && $stable(
        wr_data[c]
    ));
    a_write_last :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_data_valid[c] && wr_data_ready[c] |-> wr_data[c].last == beat_last);
    a_response_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_response[c].b_push |-> !g_response[c].b_full);
    a_outstanding_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        outstanding_r[c] <= OUTSTANDING_W'(WRITE_OUTSTANDING));
  end
`endif

endmodule
