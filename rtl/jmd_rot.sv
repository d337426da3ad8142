// Rotation of a received vector by its block's Q^H.
//
// We read the two Q^H halves in the first two cycles of the frame and keep
// the ROT_CMUL complex multipliers busy for four cycles. jmd_rot_operand
// times the frame and registers the multiplier operands, and jmd_rot_sum adds
// the products into rows, rounds and saturates them into the real-valued z.
module jmd_rot
  import jmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                      i_valid,
    input vec_tag_t                  i_tag,
    input logic     [SMP_WORD_W-1:0] i_data,

    output logic                 o_qh_rd,
    output logic [    CTX_W-1:0] o_qh_rd_ctx,
    output logic                 o_qh_rd_bank,
    output logic                 o_qh_rd_half,
    output logic                 o_qh_rd_last,
    input  logic [QH_HALF_W-1:0] i_qh_rd_data,

    output logic                                o_valid,
    output vec_tag_t                            o_tag,
    output logic     [ NUM_LEVELS-1:0][Z_W-1:0] o_z,
    output surv_t    [K_PER_CYCLE-1:0]          o_surv
);

  logic                                   mul_valid;
  logic        [      ROT_CMUL-1:0][31:0] mul_q;
  logic        [ROT_HALF_FEEDS-1:0][31:0] mul_y;
  logic        [      ROT_CMUL-1:0]       prod_valid;
  logic signed [    ROT_PROD_W-1:0]       prod        [ROT_CMUL][2];
  logic                                   total_valid;

  // Frame timing and operands
  jmd_rot_operand u_operand (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_tag        (i_tag),
      .i_data       (i_data),
      .o_qh_rd      (o_qh_rd),
      .o_qh_rd_ctx  (o_qh_rd_ctx),
      .o_qh_rd_bank (o_qh_rd_bank),
      .o_qh_rd_half (o_qh_rd_half),
      .o_qh_rd_last (o_qh_rd_last),
      .i_qh_rd_data (i_qh_rd_data),
      .o_mul_valid  (mul_valid),
      .o_mul_q      (mul_q),
      .o_mul_y      (mul_y),
      .o_total_valid(total_valid),
      .o_valid      (o_valid),
      .o_tag        (o_tag),
      .o_surv       (o_surv)
  );

  // Complex multipliers
  for (genvar m = 0; m < ROT_CMUL; m++) begin : g_mul
    jmd_cmul #(
        .A_W   (Q_W),
        .B_W   (SAMPLE_W),
        .CONJ_A(1'b0),
        .PIPE  (2)
    ) u_cmul (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(mul_valid),
        .i_a_re (mul_q[m][15:0]),
        .i_a_im (mul_q[m][31:16]),
        .i_b_re (mul_y[m%ROT_HALF_FEEDS][15:0]),
        .i_b_im (mul_y[m%ROT_HALF_FEEDS][31:16]),
        .o_valid(prod_valid[m]),
        .o_p_re (prod[m][0]),
        .o_p_im (prod[m][1])
    );
  end

  // Row sums and saturation
  jmd_rot_sum u_sum (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_prod_valid (prod_valid),
      .i_prod       (prod),
      .i_total_valid(total_valid),
      .o_z          (o_z)
  );

endmodule
