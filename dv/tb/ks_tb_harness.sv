module ks_tb_harness #(
  parameter string TEST = "single",
  parameter bit LARGE = 0,
  // the large parameter set with another slot count, where nonzero
  parameter int SLOTS = 0,
  parameter string PREFIX = "",
  parameter longint unsigned SEED = 1,
  parameter longint unsigned MAX_CYCLES = 3_000_000
);
  import ks_tb_pkg::*;

  localparam int PORTS = LARGE ? 4 : 2;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  ks_tb_if bus (.clk(clk));

  logic [PORTS-1:0] s_tready;
  always_comb begin
    bus.s_tready = '0;
    bus.s_tready[PORTS-1:0] = s_tready;
  end

  // the build tops and ks_top have the same ports
  `define KS_TB_DUT_PORTS \
    .i_clk(clk), \
    .i_rst_n(bus.rst_n), \
    .i_csr_awvalid(bus.csr_awvalid), \
    .o_csr_awready(bus.csr_awready), \
    .i_csr_awaddr(bus.csr_awaddr), \
    .i_csr_wvalid(bus.csr_wvalid), \
    .o_csr_wready(bus.csr_wready), \
    .i_csr_wdata(bus.csr_wdata), \
    .i_csr_wstrb(bus.csr_wstrb), \
    .o_csr_bvalid(bus.csr_bvalid), \
    .i_csr_bready(bus.csr_bready), \
    .o_csr_bresp(bus.csr_bresp), \
    .i_csr_arvalid(bus.csr_arvalid), \
    .o_csr_arready(bus.csr_arready), \
    .i_csr_araddr(bus.csr_araddr), \
    .o_csr_rvalid(bus.csr_rvalid), \
    .i_csr_rready(bus.csr_rready), \
    .o_csr_rdata(bus.csr_rdata), \
    .o_csr_rresp(bus.csr_rresp), \
    .o_m_awvalid(bus.m_awvalid), \
    .i_m_awready(bus.m_awready), \
    .o_m_awid(bus.m_awid), \
    .o_m_awaddr(bus.m_awaddr), \
    .o_m_awlen(bus.m_awlen), \
    .o_m_awsize(bus.m_awsize), \
    .o_m_awburst(bus.m_awburst), \
    .o_m_wvalid(bus.m_wvalid), \
    .i_m_wready(bus.m_wready), \
    .o_m_wdata(bus.m_wdata), \
    .o_m_wstrb(bus.m_wstrb), \
    .o_m_wlast(bus.m_wlast), \
    .i_m_bvalid(bus.m_bvalid), \
    .o_m_bready(bus.m_bready), \
    .i_m_bid(bus.m_bid), \
    .i_m_bresp(bus.m_bresp), \
    .o_m_arvalid(bus.m_arvalid), \
    .i_m_arready(bus.m_arready), \
    .o_m_arid(bus.m_arid), \
    .o_m_araddr(bus.m_araddr), \
    .o_m_arlen(bus.m_arlen), \
    .o_m_arsize(bus.m_arsize), \
    .o_m_arburst(bus.m_arburst), \
    .i_m_rvalid(bus.m_rvalid), \
    .o_m_rready(bus.m_rready), \
    .i_m_rid(bus.m_rid), \
    .i_m_rdata(bus.m_rdata), \
    .i_m_rresp(bus.m_rresp), \
    .i_m_rlast(bus.m_rlast), \
    .o_irq(bus.irq), \
    .o_freq_valid(bus.freq_valid), \
    .i_freq_ready(bus.freq_ready), \
    .o_freq_kind(bus.freq_kind), \
    .o_freq_id(bus.freq_id), \
    .o_freq_channel(bus.freq_channel), \
    .o_freq_die(bus.freq_die), \
    .o_freq_block(bus.freq_block), \
    .o_freq_page(bus.freq_page), \
    .o_freq_offsets(bus.freq_offsets), \
    .o_freq_xfer(bus.freq_xfer), \
    .i_fcredit(bus.fcredit), \
    .i_fresp_valid(bus.fresp_valid), \
    .o_fresp_ready(bus.fresp_ready), \
    .i_fresp_id(bus.fresp_id), \
    .i_fresp_status(bus.fresp_status), \
    .i_s_tvalid(bus.s_tvalid[PORTS-1:0]), \
    .o_s_tready(s_tready), \
    .i_s_tdata(bus.s_tdata[PORTS-1:0]), \
    .i_s_tlast(bus.s_tlast[PORTS-1:0]), \
    .i_s_tuser(bus.s_tuser[PORTS-1:0])

  if (SLOTS != 0) begin : g_slots
    ks_top #(
      .NUM_CORES(4),
      .NUM_TAGS(128),
      .NUM_PORTS(4),
      .NUM_SLOTS(SLOTS),
      .FLASH_CREDITS(32)
    ) dut (
      `KS_TB_DUT_PORTS
    );
  end else if (LARGE) begin : g_large
    ks_large dut (
      `KS_TB_DUT_PORTS
    );
  end else begin : g_small
    ks_small dut (
      `KS_TB_DUT_PORTS
    );
  end

  `undef KS_TB_DUT_PORTS

  initial begin
    build_t build;
    ks_env env;
    ks_rule_tests tests;
    static longint unsigned seed = SEED;
    static string test_name = TEST;
    void'($value$plusargs("tb_seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    build.name = SLOTS != 0 ? $sformatf("ks_top with %0d slots", SLOTS) : LARGE ? "ks_large" : "ks_small";
    build.cores = LARGE ? 4 : 1;
    build.tags = LARGE ? 128 : 32;
    build.ports = PORTS;
    build.slots = SLOTS != 0 ? SLOTS : LARGE ? 16 : 4;
    build.credits = 32;
    build.shipped = SLOTS == 0;
    env = new(bus, build, $sformatf("tb_top_%s%s", PREFIX, test_name), seed, MAX_CYCLES);
    tests = new(env);
    tests.run(test_name);
  end

  // The units take their reset through registers of the top, which hold their start values until
  // the first clock edge. Assertions wait until the first reset has passed these registers, so
  // that a random start state is not checked in that first cycle.
  initial begin
    $assertoff;
    @(posedge clk);
    while (bus.rst_n !== 1'b0) @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  // nothing is offered or accepted while in reset
  property p_quiet_in_reset;
    @(posedge clk) !bus.rst_n |->
      !bus.csr_awready && !bus.csr_wready && !bus.csr_bvalid && !bus.csr_arready &&
      !bus.csr_rvalid && !bus.m_awvalid && !bus.m_wvalid && !bus.m_bready && !bus.m_arvalid &&
      !bus.m_rready && !bus.irq && !bus.freq_valid && !bus.fresp_ready && s_tready == '0;
  endproperty
  a_quiet_in_reset: assert property (p_quiet_in_reset)
    else tb_error("a ready or valid output is high in reset");

  // responses and read data are taken from the second cycle after reset
  a_always_ready: assert property (@(posedge clk)
    bus.rst_n && $past(bus.rst_n) |-> bus.m_rready && bus.m_bready)
    else tb_error("rready or bready low outside reset");
  a_fresp_ready_first: assert property (@(posedge clk)
    bus.rst_n && $past(bus.rst_n) && !$past(bus.rst_n, 2) |-> bus.fresp_ready)
    else tb_error("fresp_ready low in the second cycle after reset");

  // a flash response waits at most one cycle behind a packet end
  a_fresp_ready_gap: assert property (@(posedge clk)
    bus.rst_n && $past(bus.rst_n) && $past(bus.rst_n, 2) |-> bus.fresp_ready || $past(bus.fresp_ready))
    else tb_error("fresp_ready low in two cycles in a row");

  // payloads hold while valid waits for ready
  a_aw_stable: assert property (@(posedge clk) disable iff (!bus.rst_n)
    bus.m_awvalid && !bus.m_awready |=> bus.m_awvalid && $stable({bus.m_awid, bus.m_awaddr, bus.m_awlen, bus.m_awsize, bus.m_awburst}))
    else tb_error("write address changed before awready");
  a_w_stable: assert property (@(posedge clk) disable iff (!bus.rst_n)
    bus.m_wvalid && !bus.m_wready |=> bus.m_wvalid && $stable({bus.m_wdata, bus.m_wstrb, bus.m_wlast}))
    else tb_error("write data changed before wready");
  a_ar_stable: assert property (@(posedge clk) disable iff (!bus.rst_n)
    bus.m_arvalid && !bus.m_arready |=> bus.m_arvalid && $stable({bus.m_arid, bus.m_araddr, bus.m_arlen, bus.m_arsize, bus.m_arburst}))
    else tb_error("read address changed before arready");
  a_freq_stable: assert property (@(posedge clk) disable iff (!bus.rst_n)
    bus.freq_valid && !bus.freq_ready |=> bus.freq_valid && $stable({bus.freq_kind, bus.freq_id, bus.freq_channel, bus.freq_die, bus.freq_block, bus.freq_page, bus.freq_offsets, bus.freq_xfer}))
    else tb_error("flash request changed before freq_ready");
  a_csr_b_stable: assert property (@(posedge clk) disable iff (!bus.rst_n)
    bus.csr_bvalid && !bus.csr_bready |=> bus.csr_bvalid && $stable(bus.csr_bresp))
    else tb_error("csr write response changed before bready");
  a_csr_r_stable: assert property (@(posedge clk) disable iff (!bus.rst_n)
    bus.csr_rvalid && !bus.csr_rready |=> bus.csr_rvalid && $stable({bus.csr_rdata, bus.csr_rresp}))
    else tb_error("csr read data changed before rready");

  // outputs are known once out of reset
  a_known: assert property (@(posedge clk)
    bus.rst_n |-> !$isunknown({bus.csr_awready, bus.csr_wready, bus.csr_bvalid, bus.csr_arready, bus.csr_rvalid,
                               bus.m_awvalid, bus.m_wvalid, bus.m_arvalid, bus.m_rready, bus.m_bready,
                               bus.irq, bus.freq_valid, bus.fresp_ready, s_tready}))
    else tb_error("unknown handshake output");
  a_known_payload: assert property (@(posedge clk)
    bus.rst_n && bus.freq_valid |-> !$isunknown({bus.freq_kind, bus.freq_id, bus.freq_channel, bus.freq_die,
                                                 bus.freq_block, bus.freq_page}))
    else tb_error("unknown flash request payload");
endmodule
