// Pipelined complex multiplier with exact full-width results.
//
// The four real products are registered in one stage and summed in the next,
// so every stage holds either a multiply or an add. CONJ_A multiplies by the
// conjugate of a. PIPE 3 adds an input register in front of the multipliers.
module jmd_cmul #(
    parameter  int A_W    = 16,
    parameter  int B_W    = 16,
    parameter  bit CONJ_A = 1'b0,
    parameter  int PIPE   = 2,
    localparam int P_W    = A_W + B_W + 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic signed [A_W-1:0] i_a_re,
    input  logic signed [A_W-1:0] i_a_im,
    input  logic signed [B_W-1:0] i_b_re,
    input  logic signed [B_W-1:0] i_b_im,
    output logic                  o_valid,
    output logic signed [P_W-1:0] o_p_re,
    output logic signed [P_W-1:0] o_p_im
);

  localparam int PROD_W = A_W + B_W;

  logic                     in_valid;
  logic signed [   A_W-1:0] a_re;
  logic signed [   A_W-1:0] a_im;
  logic signed [   B_W-1:0] b_re;
  logic signed [   B_W-1:0] b_im;
  logic                     prod_valid_r;
  logic signed [PROD_W-1:0] re_re_r;
  logic signed [PROD_W-1:0] im_im_r;
  logic signed [PROD_W-1:0] re_im_r;
  logic signed [PROD_W-1:0] im_re_r;
  logic                     sum_valid_r;
  logic signed [   P_W-1:0] p_re_r;
  logic signed [   P_W-1:0] p_im_r;

  if (PIPE != 2 && PIPE != 3) begin : g_bad_pipe
    $error("jmd_cmul PIPE must be 2 or 3");
  end

  // Input register
  if (PIPE == 3) begin : g_in_reg
    logic                  in_valid_r;
    logic signed [A_W-1:0] a_re_r;
    logic signed [A_W-1:0] a_im_r;
    logic signed [B_W-1:0] b_re_r;
    logic signed [B_W-1:0] b_im_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        in_valid_r <= 1'b0;
      end else begin
        in_valid_r <= i_valid;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        a_re_r <= i_a_re;
        a_im_r <= i_a_im;
        b_re_r <= i_b_re;
        b_im_r <= i_b_im;
      end
    end

    assign in_valid = in_valid_r;
    assign a_re = a_re_r;
    assign a_im = a_im_r;
    assign b_re = b_re_r;
    assign b_im = b_im_r;
  end else begin : g_in_direct
    assign in_valid = i_valid;
    assign a_re = i_a_re;
    assign a_im = i_a_im;
    assign b_re = i_b_re;
    assign b_im = i_b_im;
  end

  // Products
  always_ff @(posedge i_clk) begin
    if (in_valid) begin
      re_re_r <= a_re * b_re;
      im_im_r <= a_im * b_im;
      re_im_r <= a_re * b_im;
      im_re_r <= a_im * b_re;
    end
  end

  // Sums
  always_ff @(posedge i_clk) begin
    if (prod_valid_r) begin
      if (CONJ_A) begin
        p_re_r <= P_W'(re_re_r) + P_W'(im_im_r);
        p_im_r <= P_W'(re_im_r) - P_W'(im_re_r);
      end else begin
        p_re_r <= P_W'(re_re_r) - P_W'(im_im_r);
        p_im_r <= P_W'(re_im_r) + P_W'(im_re_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
      sum_valid_r  <= 1'b0;
    end else begin
      prod_valid_r <= in_valid;
      sum_valid_r  <= prod_valid_r;
    end
  end

  assign o_valid = sum_valid_r;
  assign o_p_re  = p_re_r;
  assign o_p_im  = p_im_r;

endmodule
