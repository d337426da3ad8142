// Round-robin arbiter with a combinational grant.
//
// The grant goes to the first request at or after the pointer, wrapping
// around. The pointer is kept as a thermometer mask and moves just past the
// granted index when i_advance is asserted. i_advance without a request is
// ignored.
module jmd_rr_arb #(
    parameter  int N     = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx,
    output logic             o_grant_valid
);

  logic [N-1:0] mask_r;
  logic [N-1:0] masked_req;
  logic [N-1:0] candidates;

  // Grant
  assign masked_req = i_req & mask_r;
  assign candidates = (masked_req != '0) ? masked_req : i_req;
  assign o_grant = candidates & (~candidates + 1'b1);
  assign o_grant_valid = i_req != '0;

  always_comb begin
    o_grant_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (o_grant[i]) begin
        o_grant_idx = o_grant_idx | IDX_W'(i);
      end
    end
  end

  // Pointer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && o_grant_valid) begin
      mask_r <= ~(o_grant | (o_grant - 1'b1));
    end
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_grant
  ) && (o_grant & ~i_req) == '0);
  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant_valid == (o_grant != '0));
`endif

endmodule
