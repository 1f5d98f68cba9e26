module ks_onehot_enc #(
    parameter  int N           = 4,
    localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic [          N-1:0] i_onehot,
    output logic [INDEX_WIDTH-1:0] o_index
);

  always_comb begin
    o_index = '0;
    for (int i = 0; i < N; i++) begin
      if (i_onehot[i]) o_index = o_index | INDEX_WIDTH'(i);
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(i_onehot)) a_onehot : assert final ($onehot0(i_onehot));
  end
`endif

endmodule
