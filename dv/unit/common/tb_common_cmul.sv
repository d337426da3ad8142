// jmd_cmul checker against integer arithmetic
module tb_common_cmul #(
    parameter int    A_W    = 16,
    parameter int    B_W    = 16,
    parameter bit    CONJ_A = 1'b0,
    parameter int    PIPE   = 2,
    parameter int    CYCLES = 20000,
    parameter string NAME   = "cmul"
) (
    input logic i_clk
);
  timeunit 1ns; timeprecision 10ps;

  import tb_common_pkg::*;

  localparam int P_W = A_W + B_W + 1;

  typedef struct {
    bit valid;
    longint re;
    longint im;
  } result_t;

  logic                  rst_n;
  logic                  valid_in;
  logic signed [A_W-1:0] a_re;
  logic signed [A_W-1:0] a_im;
  logic signed [B_W-1:0] b_re;
  logic signed [B_W-1:0] b_im;
  logic                  valid_out;
  logic signed [P_W-1:0] p_re;
  logic signed [P_W-1:0] p_im;

  jmd_cmul #(
      .A_W   (A_W),
      .B_W   (B_W),
      .CONJ_A(CONJ_A),
      .PIPE  (PIPE)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(valid_in),
      .i_a_re (a_re),
      .i_a_im (a_im),
      .i_b_re (b_re),
      .i_b_im (b_im),
      .o_valid(valid_out),
      .o_p_re (p_re),
      .o_p_im (p_im)
  );

  tb_random           rng;
  result_t            pipeline  [$];
  int unsigned        errors;
  int unsigned        results;
  bit          [63:0] signature;

  function automatic void error(string text);
    if (errors < 10) begin
      $display("FAIL %s: %s at %0t", NAME, text, $time);
    end
    errors++;
  endfunction

  // Random operand with the extremes drawn often
  function automatic longint operand(int width);
    case (rng.below(
        8
    ))
      0: return -(64'sd1 <<< (width - 1));
      1: return (64'sd1 <<< (width - 1)) - 1;
      default: return longint'(rng.next() % (64'd1 << width)) - (64'sd1 <<< (width - 1));
    endcase
  endfunction

  // One cycle: check the result due now, then drive the next operands
  task automatic step(int unsigned valid_percent);
    result_t expected;
    longint  ar;
    longint  ai;
    longint  br;
    longint  bi;
    if (pipeline.size() == PIPE) begin
      expected = pipeline.pop_front();
      if (valid_out != expected.valid) begin
        error($sformatf("valid %0b, expected %0b", valid_out, expected.valid));
      end else if (expected.valid) begin
        results++;
        signature = {signature[62:0], signature[63]} ^ 64'(p_re) ^ (64'(p_im) << 7);
        if (longint'(p_re) != expected.re || longint'(p_im) != expected.im) begin
          error($sformatf(
                "result (%0d, %0d), expected (%0d, %0d)", p_re, p_im, expected.re, expected.im));
        end
      end
    end else if (valid_out) begin
      error("valid out of an empty pipeline");
    end

    ar = operand(A_W);
    ai = operand(A_W);
    br = operand(B_W);
    bi = operand(B_W);
    valid_in = rng.chance(valid_percent);
    a_re = A_W'(ar);
    a_im = A_W'(ai);
    b_re = B_W'(br);
    b_im = B_W'(bi);
    expected.valid = valid_in;
    if (CONJ_A) begin
      expected.re = ar * br + ai * bi;
      expected.im = ar * bi - ai * br;
    end else begin
      expected.re = ar * br - ai * bi;
      expected.im = ar * bi + ai * br;
    end
    pipeline.push_back(expected);
    @(negedge i_clk);
  endtask

  initial begin
    rng       = new(plusarg_seed(), 32'h300 + A_W * 64 + B_W * 2 + 32'(CONJ_A) + PIPE * 4096);
    errors    = 0;
    results   = 0;
    signature = '0;
    rst_n     = 1'b0;
    valid_in  = 1'b0;
    repeat (2) @(negedge i_clk);
    rst_n = 1'b1;

    repeat (CYCLES / 2) step(70);

    // Reset with results in flight
    rst_n    = 1'b0;
    valid_in = 1'b0;
    @(negedge i_clk);
    rst_n = 1'b1;
    pipeline.delete();

    repeat (CYCLES / 2) step(100);
    if (results < CYCLES / 2) begin
      error($sformatf("only %0d results", results));
    end
    finish_check(NAME, errors, signature);
  end

endmodule
