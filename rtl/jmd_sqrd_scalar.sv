// Scalar results of the QR engine: sigma and the soft-output scale from the
// noise variance, and the scaled diagonal r_k with its square per step.
//
// Both are short sequences on one shared multiplier, with registered
// operands, behind the reciprocal square root. The noise sequence runs once
// per job during the channel load and a diagonal sequence once per pivot, so
// they never overlap.
module jmd_sqrd_scalar #(
    localparam int NT_MAX = jmd_pkg::NT_MAX,
    localparam int COL_W  = $clog2(NT_MAX)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic [      jmd_pkg::AMP_W-1:0] i_amp,
    input  logic [jmd_pkg::LLR_SCALE_W-1:0] i_llr_scale,
    // reciprocal square root result, held until the next one
    input  logic [   jmd_pkg::RSQ_SH_W-1:0] i_sh,
    input  logic [      jmd_pkg::RSQ_W-1:0] i_f,
    input  logic [      jmd_pkg::RSQ_W-1:0] i_y1,
    // noise variance
    input  logic                            i_nv_valid,
    input  logic [       jmd_pkg::NV_W-1:0] i_nv,
    output logic                            o_sigma_valid,
    output logic [     jmd_pkg::QR_A_W-2:0] o_sigma,
    output logic [  jmd_pkg::SCALE_M_W-1:0] o_scale_m,
    output logic [  jmd_pkg::SCALE_S_W-1:0] o_scale_s,
    // diagonal
    input  logic                            i_diag_valid,
    input  logic [               COL_W-1:0] i_diag_step,
    input  logic                            i_diag_deficient,
    output logic [        jmd_pkg::R_W-1:0] o_rd            [NT_MAX],
    output logic [       jmd_pkg::R2_W-1:0] o_rd2           [NT_MAX],
    output logic                            o_busy
);

  import jmd_pkg::*;

  localparam int F_W = RSQ_W;
  localparam int SIGMA_W = QR_A_W - 1;
  localparam int NV_PROD_W = NV_W + F_W;
  localparam int RKK_W = QR_R_W - 1;
  localparam int RD_W = R_W - 1;
  localparam int MUL_A_W = RKK_W;
  localparam int MUL_B_W = AMP_W;
  localparam int MUL_W = MUL_A_W + MUL_B_W;
  localparam int SCALE_DROP = 14;
  localparam int SCALE_PRE_W = 2 * F_W - SCALE_DROP;
  localparam logic [SCALE_S_W-1:0] SCALE_S_BASE = SCALE_S_W'(52);
  localparam int SIGMA_ROUND = 34;
  localparam int RKK_ROUND = 10;

  // Sequence steps, one cycle each after the start. The multiplier operands
  // picked in one step give their product two steps later.
  localparam int STEPS = 8;
  localparam int NV_HIGH = 0;
  localparam int NV_SQUARE = 1;
  localparam int NV_SUM = 2;
  localparam int NV_ROUND = 3;
  localparam int NV_SCALE = 4;
  localparam int NV_SCALE_DONE = 6;
  localparam int DIAG_RKK = 1;
  localparam int DIAG_AMP = 2;
  localparam int DIAG_RD = 4;
  localparam int DIAG_SQUARE = 5;
  localparam int DIAG_WRITE = 7;

  logic [STEPS-1:0] nv_step_r;
  logic [STEPS-1:0] diag_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nv_step_r   <= '0;
      diag_step_r <= '0;
    end else begin
      nv_step_r   <= {nv_step_r[STEPS-2:0], i_nv_valid};
      diag_step_r <= {diag_step_r[STEPS-2:0], i_diag_valid};
    end
  end

  // Shared multiplier: operands picked in one cycle, product in the next
  logic [    MUL_A_W-1:0] mul_a;
  logic [    MUL_B_W-1:0] mul_b;
  logic [    MUL_A_W-1:0] mul_a_r;
  logic [    MUL_B_W-1:0] mul_b_r;
  logic [      MUL_W-1:0] mul_r;
  logic [        F_W-1:0] yv_r;
  logic [SCALE_PRE_W-1:0] scale_pre_r;
  logic [      RKK_W-1:0] rkk_r;
  logic [       RD_W-1:0] rd_stage_r;

  always_comb begin
    mul_a = '0;
    mul_b = '0;
    if (i_nv_valid) begin
      mul_a = MUL_A_W'(i_nv[F_W-1:0]);
      mul_b = MUL_B_W'(i_y1);
    end else if (nv_step_r[NV_HIGH]) begin
      mul_a = MUL_A_W'(i_nv[NV_W-1:F_W]);
      mul_b = MUL_B_W'(yv_r);
    end else if (nv_step_r[NV_SQUARE]) begin
      mul_a = MUL_A_W'(yv_r);
      mul_b = MUL_B_W'(yv_r);
    end else if (nv_step_r[NV_SCALE]) begin
      mul_a = MUL_A_W'(scale_pre_r);
      mul_b = MUL_B_W'(i_llr_scale);
    end else if (i_diag_valid) begin
      mul_a = MUL_A_W'(i_f);
      mul_b = MUL_B_W'(i_y1);
    end else if (diag_step_r[DIAG_AMP]) begin
      mul_a = rkk_r;
      mul_b = i_amp;
    end else if (diag_step_r[DIAG_SQUARE]) begin
      mul_a = MUL_A_W'(rd_stage_r);
      mul_b = MUL_B_W'(rd_stage_r);
    end
  end

  always_ff @(posedge i_clk) begin
    mul_a_r <= mul_a;
    mul_b_r <= mul_b;
    mul_r   <= mul_a_r * mul_b_r;
  end

  // Noise variance: sigma = SATU(RND(nv yv, 34 - shv/2), 17), scale_m =
  // ((yv yv) >> 14) LLR_SCALE and scale_s = 52 - shv
  logic [    2*F_W-1:0] nv_lo_r;
  logic [NV_PROD_W-1:0] nv_prod_r;
  logic [ RSQ_SH_W-1:0] nv_sh_r;
  logic [  SIGMA_W-1:0] sigma_r;
  logic [SCALE_M_W-1:0] scale_m_r;
  logic [SCALE_S_W-1:0] scale_s_r;
  logic [NV_PROD_W-1:0] nv_shifted;

  always_ff @(posedge i_clk) begin
    if (i_nv_valid) begin
      yv_r      <= i_y1;
      nv_sh_r   <= i_sh;
      scale_s_r <= SCALE_S_BASE - SCALE_S_W'(i_sh);
    end
    if (nv_step_r[NV_SQUARE]) begin
      nv_lo_r <= (2 * F_W)'(mul_r);
    end
    if (nv_step_r[NV_SUM]) begin
      nv_prod_r <= {(2 * F_W)'(mul_r) + (2 * F_W)'(nv_lo_r[2*F_W-1:F_W]), nv_lo_r[F_W-1:0]};
    end
    if (nv_step_r[NV_ROUND]) begin
      scale_pre_r <= SCALE_PRE_W'(mul_r >> SCALE_DROP);
    end
    if (nv_step_r[NV_SCALE_DONE]) begin
      scale_m_r <= SCALE_M_W'(mul_r);
    end
  end

  // The product is shifted by s - 1 first, then rounded with an increment
  assign nv_shifted = nv_prod_r >> (RSQ_SH_W'(SIGMA_ROUND - 1) - (nv_sh_r >> 1));

  always_ff @(posedge i_clk) begin
    if (nv_step_r[NV_ROUND]) begin
      if (nv_shifted >= NV_PROD_W'((1 << (SIGMA_W + 1)) - 1)) begin
        sigma_r <= '1;
      end else begin
        sigma_r <= SIGMA_W'((nv_shifted[SIGMA_W:0] + 1'b1) >> 1);
      end
    end
  end

  assign o_sigma_valid = nv_step_r[NV_SCALE];
  assign o_sigma       = sigma_r;
  assign o_scale_m     = scale_m_r;
  assign o_scale_s     = scale_s_r;

  // Diagonal: R_kk = SAT(RND(f y1, 10 + sh/2), 20), r_k = SAT(RND(R_kk amp,
  // 16), 18) and r_k squared. None of them is negative.
  logic [   COL_W-1:0] diag_k_r;
  logic [RSQ_SH_W-1:0] diag_sh_r;
  logic                diag_zero_r;
  logic [   MUL_W-1:0] fy_shifted;
  logic [   MUL_W-1:0] amp_shifted;
  logic [     R_W-1:0] rd_r        [NT_MAX];
  logic [    R2_W-1:0] rd2_r       [NT_MAX];

  assign fy_shifted  = mul_r >> (RSQ_SH_W'(RKK_ROUND - 1) + (diag_sh_r >> 1));
  assign amp_shifted = mul_r >> (AMP_FRAC - 1);

  always_ff @(posedge i_clk) begin
    if (i_diag_valid) begin
      diag_k_r    <= i_diag_step;
      diag_sh_r   <= i_sh;
      diag_zero_r <= i_diag_deficient;
    end
    if (diag_step_r[DIAG_RKK]) begin
      if (diag_zero_r) begin
        rkk_r <= '0;
      end else if (fy_shifted >= MUL_W'((1 << (RKK_W + 1)) - 1)) begin
        rkk_r <= '1;
      end else begin
        rkk_r <= RKK_W'((fy_shifted[RKK_W:0] + 1'b1) >> 1);
      end
    end
    if (diag_step_r[DIAG_RD]) begin
      if (amp_shifted >= MUL_W'((1 << (RD_W + 1)) - 1)) begin
        rd_stage_r <= '1;
      end else begin
        rd_stage_r <= RD_W'((amp_shifted[RD_W:0] + 1'b1) >> 1);
      end
    end
    if (diag_step_r[DIAG_WRITE]) begin
      rd_r[diag_k_r]  <= R_W'(rd_stage_r);
      rd2_r[diag_k_r] <= R2_W'(mul_r);
    end
  end

  assign o_rd   = rd_r;
  assign o_rd2  = rd2_r;
  assign o_busy = nv_step_r != '0 || diag_step_r != '0;

`ifndef SYNTHESIS
  a_one_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((i_nv_valid || nv_step_r != '0) && (i_diag_valid || diag_step_r != '0)));
`endif

endmodule
