// jmd_rr_arb checker against a pointer model
module tb_common_rr_arb #(
    parameter int    N      = 4,
    parameter int    CYCLES = 20000,
    parameter string NAME   = "rr_arb"
) (
    input logic i_clk
);
  timeunit 1ns; timeprecision 10ps;

  import tb_common_pkg::*;

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;

  logic             rst_n;
  logic [    N-1:0] req;
  logic             advance;
  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic             grant_valid;

  jmd_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_req        (req),
      .i_advance    (advance),
      .o_grant      (grant),
      .o_grant_idx  (grant_idx),
      .o_grant_valid(grant_valid)
  );

  tb_random           rng;
  int unsigned        errors;
  bit          [63:0] signature;
  int unsigned        pointer;
  int unsigned        grants    [N];

  function automatic void error(string text);
    if (errors < 10) begin
      $display("FAIL %s: %s at %0t", NAME, text, $time);
    end
    errors++;
  endfunction

  // One cycle: drive requests, check the grant once it settles, move the pointer
  task automatic step(int unsigned req_percent, int unsigned advance_percent);
    int expected;
    for (int i = 0; i < N; i++) begin
      req[i] = rng.chance(req_percent);
    end
    advance = rng.chance(advance_percent);
    #0.5;

    expected = -1;
    for (int offset = 0; offset < N; offset++) begin
      if (expected < 0 && req[(pointer+offset)%N]) begin
        expected = (pointer + offset) % N;
      end
    end
    if (grant_valid != (expected >= 0)) begin
      error($sformatf("grant_valid %0b for requests %b", grant_valid, req));
    end
    if (expected >= 0) begin
      if (grant != N'(1) << expected || grant_idx != IDX_W'(expected)) begin
        error($sformatf(
              "grant %b index %0d, expected %0d for requests %b pointer %0d",
              grant,
              grant_idx,
              expected,
              req,
              pointer
              ));
      end
      signature = {signature[62:0], signature[63]} ^ 64'(expected);
      if (advance && rst_n) begin
        pointer = (expected + 1) % N;
        grants[expected]++;
      end
    end else if (grant != '0) begin
      error("grant without a request");
    end
    @(negedge i_clk);
  endtask

  initial begin
    rng       = new(plusarg_seed(), 32'h200 + N);
    errors    = 0;
    signature = '0;
    pointer   = 0;
    for (int i = 0; i < N; i++) begin
      grants[i] = 0;
    end
    rst_n   = 1'b0;
    req     = '0;
    advance = 1'b0;
    repeat (2) @(negedge i_clk);
    rst_n = 1'b1;

    repeat (CYCLES / 4) step(50, 70);
    repeat (CYCLES / 4) step(10, 90);

    // Reset in mid-traffic, the pointer starts over at zero
    rst_n = 1'b0;
    step(50, 100);
    rst_n   = 1'b1;
    pointer = 0;

    repeat (CYCLES / 4) step(90, 50);

    // Every index is served equally when all request and every grant advances
    for (int i = 0; i < N; i++) begin
      grants[i] = 0;
    end
    repeat (CYCLES / 4) step(100, 100);
    for (int i = 0; i < N; i++) begin
      if (grants[i] < (CYCLES / 4) / N) begin
        error($sformatf("index %0d won %0d of %0d grants", i, grants[i], CYCLES / 4));
      end
    end
    finish_check(NAME, errors, signature);
  end

endmodule
