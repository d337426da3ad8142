// Exhaustive comparison of jmd_sqrd_scalar against a mutant copy of it
//
// The mutant runner renames the mutated module to jmd_sqrd_scalar_mutant. Both
// get the diagonal from jmd_rsqrt for every normalized mantissa and shift a
// column norm can have, once per amplitude, so every diagonal the QR engine
// can feed them is tried. We also recompute r_k here and count the products
// that land exactly on the r_k saturation limit, where a changed compare
// would show.
module equiv_sqrd_scalar;
  import jmd_pkg::*;

  timeunit 1ns; timeprecision 10ps;

  localparam int AMPS = 3;
  localparam int RD_W = R_W - 1;
  localparam longint LIMIT = (64'd1 << (RD_W + 1)) - 1;
  localparam logic [AMP_W-1:0] AMP[AMPS] = '{AMP_QPSK, AMP_QAM16, AMP_QAM64};

  logic                 clk;
  logic                 rst_n;
  logic                 x_valid;
  logic [QR_NORM_W-1:0] x;
  logic                 root_valid;
  logic [          5:0] sh;
  logic [    RSQ_W-1:0] f;
  logic [    RSQ_W-1:0] y1;
  logic                 unused_tag;
  logic                 diag_valid;
  logic                 deficient;

  logic [     R_W-1:0] rd_gold    [AMPS][NT_MAX];
  logic [    R2_W-1:0] rd2_gold   [AMPS][NT_MAX];
  logic [     R_W-1:0] rd_mutant  [AMPS][NT_MAX];
  logic [    R2_W-1:0] rd2_mutant [AMPS][NT_MAX];

  longint cases;
  longint saturated;
  longint on_limit;
  longint nearest;
  int     errors;

  initial clk = 1'b0;
  always #1.25 clk = !clk;

  jmd_rsqrt u_rsqrt (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(x_valid),
      .i_x    (x),
      .i_tag  (1'b0),
      .o_valid(root_valid),
      .o_sh   (sh),
      .o_f    (f),
      .o_y1   (y1),
      .o_tag  (unused_tag)
  );

  for (genvar a = 0; a < AMPS; a++) begin : g_amp
    logic                   unused_gold;
    logic                   unused_mutant;
    logic [QR_A_W-2:0]      unused_sigma     [2];
    logic [SCALE_M_W-1:0]   unused_scale_m   [2];
    logic [SCALE_S_W-1:0]   unused_scale_s   [2];
    logic                   unused_busy      [2];

    jmd_sqrd_scalar u_gold (
        .i_clk           (clk),
        .i_rst_n         (rst_n),
        .i_amp           (AMP[a]),
        .i_llr_scale     ('0),
        .i_sh            (sh),
        .i_f             (f),
        .i_y1            (y1),
        .i_nv_valid      (1'b0),
        .i_nv            ('0),
        .o_sigma_valid   (unused_gold),
        .o_sigma         (unused_sigma[0]),
        .o_scale_m       (unused_scale_m[0]),
        .o_scale_s       (unused_scale_s[0]),
        .i_diag_valid    (diag_valid),
        .i_diag_step     ('0),
        .i_diag_deficient(deficient),
        .o_rd            (rd_gold[a]),
        .o_rd2           (rd2_gold[a]),
        .o_busy          (unused_busy[0])
    );

    jmd_sqrd_scalar_mutant u_mutant (
        .i_clk           (clk),
        .i_rst_n         (rst_n),
        .i_amp           (AMP[a]),
        .i_llr_scale     ('0),
        .i_sh            (sh),
        .i_f             (f),
        .i_y1            (y1),
        .i_nv_valid      (1'b0),
        .i_nv            ('0),
        .o_sigma_valid   (unused_mutant),
        .o_sigma         (unused_sigma[1]),
        .o_scale_m       (unused_scale_m[1]),
        .o_scale_s       (unused_scale_s[1]),
        .i_diag_valid    (diag_valid),
        .i_diag_step     ('0),
        .i_diag_deficient(deficient),
        .o_rd            (rd_mutant[a]),
        .o_rd2           (rd2_mutant[a]),
        .o_busy          (unused_busy[1])
    );
  end

  // r_k as the arithmetic rules give it, from the root the engine got
  function automatic longint expected_rd(longint amp);
    longint rkk;
    longint shifted;
    rkk = (longint'(f) * longint'(y1) + (64'd1 << (9 + sh / 2))) >> (10 + sh / 2);
    if (rkk > (64'd1 << (QR_R_W - 1)) - 1) begin
      rkk = (64'd1 << (QR_R_W - 1)) - 1;
    end
    shifted = (rkk * amp) >> (AMP_FRAC - 1);
    if (shifted == LIMIT) begin
      on_limit++;
    end
    if (shifted < LIMIT && LIMIT - shifted < nearest) begin
      nearest = LIMIT - shifted;
    end
    if (shifted > LIMIT && shifted - LIMIT < nearest) begin
      nearest = shifted - LIMIT;
    end
    return (shifted >= LIMIT) ? (64'd1 << RD_W) - 1 : (shifted + 1) >> 1;
  endfunction

  task automatic one_case(input logic [QR_NORM_W-1:0] norm, input logic zero);
    x_valid <= 1'b1;
    x <= norm;
    @(posedge clk);
    x_valid <= 1'b0;
    while (!root_valid) @(posedge clk);
    diag_valid <= 1'b1;
    deficient  <= zero;
    @(posedge clk);
    diag_valid <= 1'b0;
    repeat (9) @(posedge clk);
    cases++;
    for (int a = 0; a < AMPS; a++) begin
      longint want;
      want = zero ? 0 : expected_rd(longint'(AMP[a]));
      if (longint'(rd_gold[a][0]) == (64'd1 << RD_W) - 1) begin
        saturated++;
      end
      if (longint'(rd_gold[a][0]) != want) begin
        if (errors < 10) $display("FAIL equiv: norm %0d amplitude %0d gives r_k %0d, expected %0d",
                                  norm, AMP[a], rd_gold[a][0], want);
        errors++;
      end
      if (rd_gold[a][0] != rd_mutant[a][0] || rd2_gold[a][0] != rd2_mutant[a][0]) begin
        if (errors < 10) $display("FAIL equiv: norm %0d amplitude %0d, r_k %0d/%0d, mutant %0d/%0d",
                                  norm, AMP[a], rd_gold[a][0], rd2_gold[a][0], rd_mutant[a][0],
                                  rd2_mutant[a][0]);
        errors++;
      end
    end
  endtask

  // Every (shift, mantissa) pair the root can see, by its smallest norm
  initial begin
    logic [QR_NORM_W-1:0] norm;

    rst_n = 1'b0;
    x_valid = 1'b0;
    x = '0;
    diag_valid = 1'b0;
    deficient = 1'b0;
    cases = 0;
    saturated = 0;
    on_limit = 0;
    nearest = LIMIT;
    errors = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int shift = 0; shift < QR_NORM_W; shift += 2) begin
      for (int mantissa = 1 << (RSQ_W - 2); mantissa < (1 << RSQ_W); mantissa++) begin
        norm = QR_NORM_W'((longint'(mantissa) << (QR_NORM_W - RSQ_W)) >> shift);
        if ((norm << shift) >> (QR_NORM_W - RSQ_W) == QR_NORM_W'(mantissa) && norm != '0) begin
          one_case(norm, 1'b0);
        end
      end
    end
    one_case('0, 1'b0);
    one_case(QR_NORM_W'(63), 1'b1);

    $display("equiv: %0d norms, %0d saturated r_k, %0d products on the limit, nearest %0d away",
             cases, saturated, on_limit, nearest);
    if (errors == 0 && saturated > 0 && cases > 600000) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL equiv: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
