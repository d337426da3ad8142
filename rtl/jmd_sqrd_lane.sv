// One multiplier lane of the QR engine: four real 18 x 20 multipliers.
//
// The operands arrive already steered, and negated where a product is
// subtracted. Stage 1 registers them, stage 2 multiplies, stage 3 adds the
// products in pairs (complex sums or squared magnitudes), and the outputs are
// taken from whichever stage the operation needs: rounded single products
// after stage 2 (q and R' scaling), the updated working entry after stage 3,
// and the per-lane norm part in stage 4.
module jmd_sqrd_lane #(
    parameter  int X_W     = jmd_pkg::QR_A_W,
    parameter  int Y_W     = jmd_pkg::QR_R_W,
    parameter  int A_W     = jmd_pkg::QR_A_W,
    parameter  int SUM_W   = jmd_pkg::QR_SUM_W,
    parameter  int OP_W    = jmd_pkg::QR_OP_W,
    localparam int PROD_W  = X_W + Y_W,
    localparam int SHIFT_W = jmd_pkg::QR_SHIFT_W,
    localparam int FACTORS = 4
) (
    input  logic                      i_clk,
    // operands, issue cycle
    input  logic        [   OP_W-1:0] i_op,
    input  logic signed [    X_W-1:0] i_x        [FACTORS],
    input  logic signed [    Y_W-1:0] i_y        [FACTORS],
    input  logic signed [    A_W-1:0] i_a_re,
    input  logic signed [    A_W-1:0] i_a_im,
    input  logic        [SHIFT_W-1:0] i_shift,
    // two cycles after issue
    output logic signed [    A_W-1:0] o_rnd      [FACTORS],
    // three cycles after issue
    output logic signed [  SUM_W-1:0] o_sum_re,
    output logic signed [  SUM_W-1:0] o_sum_im,
    output logic signed [    A_W-1:0] o_upd_re,
    output logic signed [    A_W-1:0] o_upd_im,
    // four cycles after issue
    output logic signed [  SUM_W-1:0] o_norm_part
);

  localparam logic [OP_W-1:0] OP_Q = OP_W'(jmd_pkg::QR_OP_Q);
  // Rounding position 19 - 4 j of a single product, j from i_shift
  localparam int ROUND_TOP = 19;
  localparam int ROUND_STEP = 4;

  localparam int Q_SAT_W = jmd_pkg::Q_W;
  localparam int S_SAT_W = jmd_pkg::R_W;
  localparam int UPD_SHIFT = jmd_pkg::Q_FRAC - 1;

  // Operand registers
  logic signed [    X_W-1:0] x_r      [FACTORS];
  logic signed [    Y_W-1:0] y_r      [FACTORS];
  logic        [   OP_W-1:0] op1_r;
  logic signed [    A_W-1:0] a1_re_r;
  logic signed [    A_W-1:0] a1_im_r;
  logic        [SHIFT_W-1:0] shift1_r;

  always_ff @(posedge i_clk) begin
    x_r      <= i_x;
    y_r      <= i_y;
    op1_r    <= i_op;
    a1_re_r  <= i_a_re;
    a1_im_r  <= i_a_im;
    shift1_r <= i_shift;
  end

  // Products
  logic signed [ PROD_W-1:0] prod_r   [FACTORS];
  logic        [   OP_W-1:0] op2_r;
  logic signed [    A_W-1:0] a2_re_r;
  logic signed [    A_W-1:0] a2_im_r;
  logic        [SHIFT_W-1:0] shift2_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < FACTORS; m++) begin
      prod_r[m] <= x_r[m] * y_r[m];
    end
    op2_r    <= op1_r;
    a2_re_r  <= a1_re_r;
    a2_im_r  <= a1_im_r;
    shift2_r <= shift1_r;
  end

  // Rounded single products: SAT(RND(p, 20 - 4 j), 16 for q or 18 for R'),
  // j from i_shift. We shift first and round with an increment, and the
  // saturation bounds are tested on the shifted value so they run beside the
  // increment.
  for (genvar m = 0; m < FACTORS; m++) begin : g_rnd
    logic signed [PROD_W-1:0] shifted;
    logic signed [   A_W+1:0] low;
    logic                     pos_sat;
    logic                     neg_sat;
    logic signed [   A_W-1:0] sat_max;

    always_comb begin
      case (shift2_r)
        SHIFT_W'(0): shifted = prod_r[m] >>> ROUND_TOP;
        SHIFT_W'(1): shifted = prod_r[m] >>> (ROUND_TOP - ROUND_STEP);
        SHIFT_W'(2): shifted = prod_r[m] >>> (ROUND_TOP - 2 * ROUND_STEP);
        SHIFT_W'(3): shifted = prod_r[m] >>> (ROUND_TOP - 3 * ROUND_STEP);
        default:     shifted = prod_r[m] >>> (ROUND_TOP - 4 * ROUND_STEP);
      endcase
    end

    assign low = shifted[A_W+1:0];

    always_comb begin
      if (op2_r == OP_Q) begin
        pos_sat = shifted >= PROD_W'((1 << Q_SAT_W) - 1);
        neg_sat = shifted <= -PROD_W'(1 << Q_SAT_W);
        sat_max = A_W'((1 << (Q_SAT_W - 1)) - 1);
      end else begin
        pos_sat = shifted >= PROD_W'((1 << S_SAT_W) - 1);
        neg_sat = shifted <= -PROD_W'(1 << S_SAT_W);
        sat_max = A_W'((1 << (S_SAT_W - 1)) - 1);
      end
      if (pos_sat) begin
        o_rnd[m] = sat_max;
      end else if (neg_sat) begin
        o_rnd[m] = -sat_max;
      end else begin
        o_rnd[m] = A_W'((low + (A_W + 2)'(1)) >>> 1);
      end
    end
  end

  // Complex sums, or two squared magnitudes
  logic signed [SUM_W-1:0] sum_re_r;
  logic signed [SUM_W-1:0] sum_im_r;
  logic signed [  A_W-1:0] a3_re_r;
  logic signed [  A_W-1:0] a3_im_r;

  always_ff @(posedge i_clk) begin
    sum_re_r <= SUM_W'(prod_r[0]) + SUM_W'(prod_r[1]);
    sum_im_r <= SUM_W'(prod_r[2]) + SUM_W'(prod_r[3]);
    a3_re_r  <= a2_re_r;
    a3_im_r  <= a2_im_r;
  end

  assign o_sum_re = sum_re_r;
  assign o_sum_im = sum_im_r;

  // Update: a - RND(s, 14) is (2a - (s >>> 13)) >>> 1, one subtraction
  function automatic logic signed [A_W-1:0] update(input logic signed [A_W-1:0] a,
                                                   input logic signed [SUM_W-1:0] s);
    logic signed [SUM_W-UPD_SHIFT:0] diff;
    logic signed [SUM_W-UPD_SHIFT:0] half;
    logic signed [A_W-1:0] limit;
    diff  = ((SUM_W - UPD_SHIFT + 1)'(a) <<< 1) - (SUM_W - UPD_SHIFT + 1)'(s >>> UPD_SHIFT);
    half  = diff >>> 1;
    limit = A_W'((1 << (A_W - 1)) - 1);
    if (half > (SUM_W - UPD_SHIFT + 1)'(limit)) begin
      return limit;
    end else if (half < -(SUM_W - UPD_SHIFT + 1)'(limit)) begin
      return -limit;
    end else begin
      return half[A_W-1:0];
    end
  endfunction

  assign o_upd_re = update(a3_re_r, sum_re_r);
  assign o_upd_im = update(a3_im_r, sum_im_r);

  // Norm part
  logic signed [SUM_W-1:0] norm_part_r;

  always_ff @(posedge i_clk) begin
    norm_part_r <= sum_re_r + sum_im_r;
  end

  assign o_norm_part = norm_part_r;

endmodule
