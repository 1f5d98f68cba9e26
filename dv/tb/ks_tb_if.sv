interface ks_tb_if (
  input logic clk
);

  localparam int PORTS = 4;

  logic rst_n;

  // csr slave
  logic        csr_awvalid;
  logic        csr_awready;
  logic [15:0] csr_awaddr;
  logic        csr_wvalid;
  logic        csr_wready;
  logic [31:0] csr_wdata;
  logic [3:0]  csr_wstrb;
  logic        csr_bvalid;
  logic        csr_bready;
  logic [1:0]  csr_bresp;
  logic        csr_arvalid;
  logic        csr_arready;
  logic [15:0] csr_araddr;
  logic        csr_rvalid;
  logic        csr_rready;
  logic [31:0] csr_rdata;
  logic [1:0]  csr_rresp;

  // host master
  logic         m_awvalid;
  logic         m_awready;
  logic [3:0]   m_awid;
  logic [63:0]  m_awaddr;
  logic [7:0]   m_awlen;
  logic [2:0]   m_awsize;
  logic [1:0]   m_awburst;
  logic         m_wvalid;
  logic         m_wready;
  logic [255:0] m_wdata;
  logic [31:0]  m_wstrb;
  logic         m_wlast;
  logic         m_bvalid;
  logic         m_bready;
  logic [3:0]   m_bid;
  logic [1:0]   m_bresp;
  logic         m_arvalid;
  logic         m_arready;
  logic [3:0]   m_arid;
  logic [63:0]  m_araddr;
  logic [7:0]   m_arlen;
  logic [2:0]   m_arsize;
  logic [1:0]   m_arburst;
  logic         m_rvalid;
  logic         m_rready;
  logic [3:0]   m_rid;
  logic [255:0] m_rdata;
  logic [1:0]   m_rresp;
  logic         m_rlast;

  logic irq;

  // flash requests, credits and responses
  logic        freq_valid;
  logic        freq_ready;
  logic        freq_kind;
  logic [23:0] freq_id;
  logic [7:0]  freq_channel;
  logic [7:0]  freq_die;
  logic [15:0] freq_block;
  logic [15:0] freq_page;
  logic [23:0] freq_offsets;
  logic [15:0] freq_xfer;
  logic        fcredit;
  logic        fresp_valid;
  logic        fresp_ready;
  logic [23:0] fresp_id;
  logic [1:0]  fresp_status;

  // sense streams, unused ports stay idle
  logic [PORTS-1:0]       s_tvalid;
  logic [PORTS-1:0]       s_tready;
  logic [PORTS-1:0][63:0] s_tdata;
  logic [PORTS-1:0]       s_tlast;
  logic [PORTS-1:0][15:0] s_tuser;

endinterface
