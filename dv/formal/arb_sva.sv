// Concurrent assertions of the jmd_rr_arb formal properties
module arb_sva #(
    parameter  int N      = 4,
    parameter  bit STEADY = 1'b0,
    localparam int IDX_W  = (N > 1) ? $clog2(N) : 1
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [    N-1:0] i_req,
    input logic             i_advance,
    input logic [    N-1:0] i_grant,
    input logic [IDX_W-1:0] i_grant_idx,
    input logic             i_grant_valid
);

  localparam int WAIT_W = $clog2(N + 1);

  logic [WAIT_W-1:0] passed_r[N];

  // Advances that went to someone else while a request was held
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if (!i_rst_n || !i_req[i] || i_grant[i]) begin
        passed_r[i] <= '0;
      end else if (i_advance && i_grant_valid && passed_r[i] != WAIT_W'(N)) begin
        passed_r[i] <= passed_r[i] + 1'b1;
      end
    end
  end

  // Properties
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_grant));
  a_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_grant & ~i_req) == '0);
  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant_valid == (i_req != '0) && (i_grant != '0) == (i_req != '0));
  a_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_valid |-> i_grant[i_grant_idx]);

  if (STEADY) begin : g_steady
    m_advance :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) i_advance);
  end

  for (genvar i = 0; i < N; i++) begin : g_requester
    a_passed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req[i] && passed_r[i] == WAIT_W'(N - 1) |-> i_grant[i]);

    if (STEADY) begin : g_cycles
      a_waited :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (i_req[i] && !i_grant[i]) [* N - 1] ##1 i_req[i] |-> i_grant[i]);
    end
  end

endmodule
