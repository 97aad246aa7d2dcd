// Index of the set bit of a one-hot vector
module hsk_onehot_index #(
    parameter  int unsigned Width  = 256,
    localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [ Width-1:0] onehot_i,
    output logic [IndexW-1:0] index_o
);

  // Every index bit is an OR over the positions that have it set, so no priority chain is built.
  always_comb begin
    index_o = '0;
    for (int i = 0; i < Width; i++) begin
      if (onehot_i[i]) index_o |= IndexW'(i);
    end
  end

`ifndef SYNTHESIS
  a_onehot :
  assert final ($onehot0(onehot_i))
  else $error("hsk_onehot_index: %b has more than one bit set", onehot_i);
`endif

endmodule
