// Formal harness of jmd_rr_arb
module arb_props #(
    parameter int N = 4
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [N-1:0] i_req,
    input logic         i_advance,
    input logic [N-1:0] i_steady_req
);

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int WAIT_W = $clog2(N + 1);

  logic                         init_r = 1'b1;
  logic [    N-1:0]             grant;
  logic [IDX_W-1:0]             grant_idx;
  logic                         grant_valid;
  logic [    N-1:0]             steady_grant;
  logic [IDX_W-1:0]             steady_grant_idx;
  logic                         steady_grant_valid;
  logic [    N-1:0][WAIT_W-1:0] passed_r;
  logic [    N-1:0][WAIT_W-1:0] waited_r;

  // The first arbiter sees any advance pattern, the second one advances in
  // every cycle as in jmd_axi_rd and jmd_ingress_credit.
  jmd_rr_arb #(
      .N(N)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (i_req),
      .i_advance    (i_advance),
      .o_grant      (grant),
      .o_grant_idx  (grant_idx),
      .o_grant_valid(grant_valid)
  );

  jmd_rr_arb #(
      .N(N)
  ) u_steady (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (i_steady_req),
      .i_advance    (1'b1),
      .o_grant      (steady_grant),
      .o_grant_idx  (steady_grant_idx),
      .o_grant_valid(steady_grant_valid)
  );

  // Reset in the first cycle
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Waiting requests
  // passed_r counts the advances that went to someone else while a request
  // was held, waited_r the cycles of the same in the steady arbiter.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if (!i_rst_n || !i_req[i] || grant[i]) begin
        passed_r[i] <= '0;
      end else if (i_advance && grant_valid && passed_r[i] != WAIT_W'(N)) begin
        passed_r[i] <= passed_r[i] + 1'b1;
      end

      if (!i_rst_n || !i_steady_req[i] || steady_grant[i]) begin
        waited_r[i] <= '0;
      end else if (waited_r[i] != WAIT_W'(N)) begin
        waited_r[i] <= waited_r[i] + 1'b1;
      end
    end
  end

  // Properties
  always_comb begin
    if (i_rst_n) begin
      p_onehot :
      assert ((grant & (grant - 1'b1)) == '0 && (steady_grant & (steady_grant - 1'b1)) == '0);
      p_subset : assert ((grant & ~i_req) == '0 && (steady_grant & ~i_steady_req) == '0);
      p_work_conserving :
      assert (grant_valid == (i_req != '0) && (grant != '0) == (i_req != '0) &&
          steady_grant_valid == (i_steady_req != '0) &&
          (steady_grant != '0) == (i_steady_req != '0));
      p_index :
      assert ((!grant_valid || grant[grant_idx]) &&
          (!steady_grant_valid || steady_grant[steady_grant_idx]));
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_requester
    always_comb begin
      if (i_rst_n) begin
        p_passed : assert (!(i_req[i] && passed_r[i] == WAIT_W'(N - 1)) || grant[i]);
        p_waited : assert (!(i_steady_req[i] && waited_r[i] == WAIT_W'(N - 1)) || steady_grant[i]);
      end
    end
  end

endmodule
