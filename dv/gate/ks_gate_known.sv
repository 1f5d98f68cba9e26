module ks_gate_known #(
    parameter int PORTS = 2
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             o_csr_awready,
    input logic             o_csr_wready,
    input logic             o_csr_bvalid,
    input logic             o_csr_arready,
    input logic             o_csr_rvalid,
    input logic             o_m_awvalid,
    input logic             o_m_wvalid,
    input logic             o_m_wlast,
    input logic             o_m_bready,
    input logic             o_m_arvalid,
    input logic             o_m_rready,
    input logic             o_irq,
    input logic             o_freq_valid,
    input logic             o_fresp_ready,
    input logic [PORTS-1:0] o_s_tready
);

  logic [PORTS+12:0] controls;
  int unsigned checked_cycles;

  assign controls = {
    o_csr_awready,
    o_csr_wready,
    o_csr_bvalid,
    o_csr_arready,
    o_csr_rvalid,
    o_m_awvalid,
    o_m_wvalid,
    o_m_bready,
    o_m_arvalid,
    o_m_rready,
    o_irq,
    o_freq_valid,
    o_fresp_ready,
    o_s_tready
  };

  // counted so that a run that never leaves reset fails
  always_ff @(posedge i_clk) begin
    if (i_rst_n === 1'b1) begin
      checked_cycles <= checked_cycles + 1;
    end
  end

  final begin
    if (checked_cycles == 0) begin
      $error("the netlist never left reset");
    end else begin
      $display("control outputs known on %0d cycles out of reset", checked_cycles);
    end
  end

  a_controls_known :
  assert property (@(posedge i_clk) i_rst_n === 1'b1 |-> !$isunknown(controls))
  else $error("a control output is unknown out of reset: %b", controls);

  // wlast is a payload bit of the write channel, so like the AXI protocol checker it is only
  // required to be known while wvalid is high
  a_wlast_known :
  assert property (@(posedge i_clk) i_rst_n === 1'b1 && o_m_wvalid === 1'b1 |-> !$isunknown(
      o_m_wlast
  ))
  else $error("wlast is unknown on a write beat");

endmodule
