// jmd_rr_arb under random requests, checked by arb_sva
module tb_formal_arb #(
    parameter int N      = 4,
    parameter bit STEADY = 1'b0
) (
    input  logic i_clk,
    output int   o_longest
);

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;

  logic             rst_n;
  logic [    N-1:0] req;
  logic             advance;
  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic             grant_valid;

  tb_formal_reset u_reset (
      .i_clk  (i_clk),
      .o_rst_n(rst_n)
  );

  jmd_rr_arb #(
      .N(N)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_req        (req),
      .i_advance    (advance),
      .o_grant      (grant),
      .o_grant_idx  (grant_idx),
      .o_grant_valid(grant_valid)
  );

  arb_sva #(
      .N     (N),
      .STEADY(STEADY)
  ) u_sva (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_req        (req),
      .i_advance    (advance),
      .i_grant      (grant),
      .i_grant_idx  (grant_idx),
      .i_grant_valid(grant_valid)
  );

  // Stimulus
  // A request mostly stays up until it is granted, as the units that use
  // the arbiter keep theirs.
  initial begin
    req       = '0;
    advance   = STEADY;
    o_longest = 0;
  end

  always @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if (!req[i]) begin
        req[i] <= $urandom_range(2) != 0;
      end else if (grant[i] && advance) begin
        req[i] <= $urandom_range(1) == 0;
      end else if ($urandom_range(31) == 0) begin
        req[i] <= 1'b0;
      end
    end
    advance <= STEADY || $urandom_range(3) != 0;
  end

  // Coverage of the checks
  always @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      if (rst_n && req[i] && u_sva.passed_r[i] == ($clog2(N + 1))'(N - 1)) begin
        o_longest <= o_longest + 1;
      end
    end
  end

endmodule
