module ks_macro_sp_model #(
    parameter  int WIDTH      = 8,
    parameter  int DEPTH      = 64,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  ce_in,
    input  logic                  we_in,
    input  logic [ADDR_WIDTH-1:0] addr_in,
    input  logic [     WIDTH-1:0] wd_in,
    output logic [     WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) memory[addr_in] <= wd_in;
  end

  // The macro does not define its output after a write, so the model drives X there to expose any
  // reader that relies on it.
  always_ff @(posedge clk) begin
    if (ce_in) rd_out <= we_in ? 'x : memory[addr_in];
  end

endmodule
