// Datapath of the QR engine: working matrix, operand steering, the multiplier
// lanes, the column reductions and the q and R registers.
//
// The lanes form a grid of NT_MAX rows by QR_CMUL / NT_MAX column slots. The
// (Nr + Nt)-row working matrix is cut into three chunks of NT_MAX rows, so an
// operation on a group of columns takes one cycle per chunk. Every cycle all
// lanes run the operation that jmd_sqrd_ctrl issues, and each result is
// written back with a feedback pulse so the controller can issue dependent
// work the cycle after.
module jmd_sqrd_dp #(
    localparam int NT_MAX    = jmd_pkg::NT_MAX,
    localparam int NR_MAX    = jmd_pkg::NR_MAX,
    localparam int LANE_ROWS = NT_MAX,
    localparam int LANE_COLS = jmd_pkg::QR_CMUL / NT_MAX,
    localparam int ROWS      = NR_MAX + NT_MAX,
    localparam int ROW_W     = $clog2(ROWS),
    localparam int COL_W     = $clog2(NT_MAX),
    localparam int GROUPS    = NT_MAX / LANE_COLS,
    localparam int GROUP_W   = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int OP_W      = jmd_pkg::QR_OP_W,
    localparam int CHUNK_W   = jmd_pkg::QR_CHUNK_W,
    localparam int SHIFT_W   = jmd_pkg::QR_SHIFT_W,
    localparam int A_W       = jmd_pkg::QR_A_W,
    localparam int Q_W       = jmd_pkg::Q_W,
    localparam int R_W       = jmd_pkg::QR_R_W,
    localparam int NORM_W    = jmd_pkg::QR_NORM_W,
    localparam int WORD_W    = jmd_pkg::H_WORD_W,
    localparam int LOAD_W    = jmd_pkg::HBUF_BEAT_ENTRIES
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // job
    input  logic                               i_clear,
    input  logic        [  jmd_pkg::AMP_W-1:0] i_amp,
    // channel load: four entries of column i_ld_col and up to three that
    // wrapped into the next column (rows 0 to 2, in slots 0 to 2)
    input  logic        [          LOAD_W-1:0] i_ld_valid,
    input  logic        [           ROW_W-1:0] i_ld_row        [   LOAD_W],
    input  logic        [          LOAD_W-1:0] i_ld_wrap_valid,
    input  logic        [           COL_W-1:0] i_ld_col,
    input  logic        [          WORD_W-1:0] i_ld_data       [   LOAD_W],
    input  logic        [          WORD_W-1:0] i_ld_wrap_data  [   LOAD_W],
    input  logic                               i_sigma_we,
    input  logic        [             A_W-2:0] i_sigma,
    // issue
    input  logic                               i_iss_valid,
    input  logic        [            OP_W-1:0] i_iss_op,
    input  logic        [         CHUNK_W-1:0] i_iss_chunk,
    input  logic                               i_iss_first,
    input  logic                               i_iss_last,
    input  logic        [         GROUP_W-1:0] i_iss_group,
    input  logic        [           COL_W-1:0] i_iss_col       [LANE_COLS],
    input  logic        [       LANE_COLS-1:0] i_iss_col_valid,
    input  logic        [           COL_W-1:0] i_iss_step,
    input  logic        [jmd_pkg::QR_Y1_W-1:0] i_iss_y1,
    input  logic        [         SHIFT_W-1:0] i_iss_shift,
    // write-back pulses
    output logic                               o_fb_q_valid,
    output logic                               o_fb_q_last,
    output logic                               o_fb_s_valid,
    output logic                               o_fb_s_last,
    output logic                               o_fb_u_valid,
    output logic        [         GROUP_W-1:0] o_fb_u_group,
    output logic        [         CHUNK_W-1:0] o_fb_u_chunk,
    output logic                               o_fb_r_valid,
    output logic        [         GROUP_W-1:0] o_fb_r_group,
    output logic                               o_fb_n_valid,
    output logic        [          NORM_W-1:0] o_fb_norm       [LANE_COLS],
    output logic        [           COL_W-1:0] o_fb_n_col      [LANE_COLS],
    output logic        [       LANE_COLS-1:0] o_fb_n_col_valid,
    // results
    output logic signed [             Q_W-1:0] o_qh_re         [   NT_MAX][NR_MAX],
    output logic signed [             Q_W-1:0] o_qh_im         [   NT_MAX][NR_MAX],
    output logic signed [             R_W-1:0] o_r_re          [   NT_MAX][NT_MAX],
    output logic signed [             R_W-1:0] o_r_im          [   NT_MAX][NT_MAX]
);

  import jmd_pkg::*;

  localparam int FACTORS = 4;
  localparam int X_W = A_W;
  localparam int Y_W = R_W;
  localparam int SUM_W = QR_SUM_W;
  localparam int ACC_W = QR_ACC_W;

  if (NR_MAX != 2 * NT_MAX || LANE_COLS * NT_MAX != QR_CMUL || LANE_COLS < 1) begin : g_bad_build
    $error("jmd_sqrd_dp expects NR_MAX = 2 NT_MAX and QR_CMUL a multiple of NT_MAX");
  end

  // Pipeline tags
  logic                 q_write;
  logic                 s_write;
  logic [  CHUNK_W-1:0] prod_chunk;
  logic                 prod_last;
  logic [    COL_W-1:0] prod_step;
  logic                 u_write;
  logic [  CHUNK_W-1:0] sum_chunk;
  logic [  GROUP_W-1:0] sum_group;
  logic [    COL_W-1:0] sum_col          [LANE_COLS];
  logic [LANE_COLS-1:0] sum_col_valid;
  logic                 r_step;
  logic                 r_done;
  logic                 r_first;
  logic [  GROUP_W-1:0] tree_r_group;
  logic [    COL_W-1:0] tree_r_row;
  logic [    COL_W-1:0] tree_r_col       [LANE_COLS];
  logic [LANE_COLS-1:0] tree_r_col_valid;
  logic                 n_step;
  logic                 n_done;
  logic                 n_first;
  logic [    COL_W-1:0] tree_n_col       [LANE_COLS];
  logic [LANE_COLS-1:0] tree_n_col_valid;

  jmd_sqrd_tag u_tag (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_iss_valid    (i_iss_valid),
      .i_iss_op       (i_iss_op),
      .i_iss_chunk    (i_iss_chunk),
      .i_iss_first    (i_iss_first),
      .i_iss_last     (i_iss_last),
      .i_iss_group    (i_iss_group),
      .i_iss_col      (i_iss_col),
      .i_iss_col_valid(i_iss_col_valid),
      .i_iss_step     (i_iss_step),
      .o_q_write      (q_write),
      .o_s_write      (s_write),
      .o_prod_chunk   (prod_chunk),
      .o_prod_last    (prod_last),
      .o_prod_step    (prod_step),
      .o_u_write      (u_write),
      .o_sum_chunk    (sum_chunk),
      .o_sum_group    (sum_group),
      .o_sum_col      (sum_col),
      .o_sum_col_valid(sum_col_valid),
      .o_r_step       (r_step),
      .o_r_done       (r_done),
      .o_r_first      (r_first),
      .o_r_group      (tree_r_group),
      .o_r_row        (tree_r_row),
      .o_r_col        (tree_r_col),
      .o_r_col_valid  (tree_r_col_valid),
      .o_n_step       (n_step),
      .o_n_done       (n_done),
      .o_n_first      (n_first),
      .o_n_col        (tree_n_col),
      .o_n_col_valid  (tree_n_col_valid)
  );

  // Working matrix
  logic        [ROWS-1:0][NT_MAX-1:0][A_W-1:0] a_re;
  logic        [ROWS-1:0][NT_MAX-1:0][A_W-1:0] a_im;
  logic signed [ A_W-1:0]                      lane_upd_re[LANE_ROWS][LANE_COLS];
  logic signed [ A_W-1:0]                      lane_upd_im[LANE_ROWS][LANE_COLS];

  jmd_sqrd_matrix u_matrix (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_clear),
      .i_ld_valid     (i_ld_valid),
      .i_ld_row       (i_ld_row),
      .i_ld_wrap_valid(i_ld_wrap_valid),
      .i_ld_col       (i_ld_col),
      .i_ld_data      (i_ld_data),
      .i_ld_wrap_data (i_ld_wrap_data),
      .i_sigma_we     (i_sigma_we),
      .i_sigma        (i_sigma),
      .i_u_write      (u_write),
      .i_u_chunk      (sum_chunk),
      .i_u_col        (sum_col),
      .i_u_col_valid  (sum_col_valid),
      .i_upd_re       (lane_upd_re),
      .i_upd_im       (lane_upd_im),
      .o_a_re         (a_re),
      .o_a_im         (a_im)
  );

  // Operand steering
  logic        [   ROWS-1:0][Q_W-1:0] q_re;
  logic        [   ROWS-1:0][Q_W-1:0] q_im;
  logic signed [    R_W-1:0]          rg_re     [   GROUPS][LANE_COLS];
  logic signed [    R_W-1:0]          rg_im     [   GROUPS][LANE_COLS];
  logic signed [    R_W-1:0]          r_re      [   NT_MAX][   NT_MAX];
  logic signed [    R_W-1:0]          r_im      [   NT_MAX][   NT_MAX];
  logic signed [    X_W-1:0]          lane_x    [LANE_ROWS][LANE_COLS] [FACTORS];
  logic signed [    Y_W-1:0]          lane_y    [LANE_ROWS][LANE_COLS] [FACTORS];
  logic signed [    A_W-1:0]          lane_a_re [LANE_ROWS][LANE_COLS];
  logic signed [    A_W-1:0]          lane_a_im [LANE_ROWS][LANE_COLS];
  logic        [SHIFT_W-1:0]          lane_shift[LANE_ROWS][LANE_COLS];

  jmd_sqrd_operand u_operand (
      .i_iss_op   (i_iss_op),
      .i_iss_chunk(i_iss_chunk),
      .i_iss_group(i_iss_group),
      .i_iss_col  (i_iss_col),
      .i_iss_y1   (i_iss_y1),
      .i_iss_shift(i_iss_shift),
      .i_amp      (i_amp),
      .i_a_re     (a_re),
      .i_a_im     (a_im),
      .i_q_re     (q_re),
      .i_q_im     (q_im),
      .i_rg_re    (rg_re),
      .i_rg_im    (rg_im),
      .i_r_re     (r_re),
      .i_r_im     (r_im),
      .o_x        (lane_x),
      .o_y        (lane_y),
      .o_a_re     (lane_a_re),
      .o_a_im     (lane_a_im),
      .o_shift    (lane_shift)
  );

  // Lanes
  logic signed [  A_W-1:0] lane_rnd      [LANE_ROWS][LANE_COLS] [FACTORS];
  logic signed [SUM_W-1:0] lane_sum_re   [LANE_ROWS][LANE_COLS];
  logic signed [SUM_W-1:0] lane_sum_im   [LANE_ROWS][LANE_COLS];
  logic signed [SUM_W-1:0] lane_norm_part[LANE_ROWS][LANE_COLS];

  for (genvar l = 0; l < LANE_ROWS; l++) begin : g_row
    for (genvar s = 0; s < LANE_COLS; s++) begin : g_col
      jmd_sqrd_lane #(
          .X_W  (X_W),
          .Y_W  (Y_W),
          .A_W  (A_W),
          .SUM_W(SUM_W),
          .OP_W (OP_W)
      ) u_lane (
          .i_clk      (i_clk),
          .i_op       (i_iss_op),
          .i_x        (lane_x[l][s]),
          .i_y        (lane_y[l][s]),
          .i_a_re     (lane_a_re[l][s]),
          .i_a_im     (lane_a_im[l][s]),
          .i_shift    (lane_shift[l][s]),
          .o_rnd      (lane_rnd[l][s]),
          .o_sum_re   (lane_sum_re[l][s]),
          .o_sum_im   (lane_sum_im[l][s]),
          .o_upd_re   (lane_upd_re[l][s]),
          .o_upd_im   (lane_upd_im[l][s]),
          .o_norm_part(lane_norm_part[l][s])
      );
    end
  end

  // Column reductions
  logic signed [ACC_W-1:0] tree_r_re_out[LANE_COLS];
  logic signed [ACC_W-1:0] tree_r_im_out[LANE_COLS];
  logic signed [ACC_W-1:0] tree_n_out   [LANE_COLS];

  for (genvar s = 0; s < LANE_COLS; s++) begin : g_reduce
    logic signed [ACC_W-1:0] r_re_in[LANE_ROWS];
    logic signed [ACC_W-1:0] r_im_in[LANE_ROWS];
    logic signed [ACC_W-1:0] n_in   [LANE_ROWS];

    for (genvar l = 0; l < LANE_ROWS; l++) begin : g_in
      assign r_re_in[l] = ACC_W'(lane_sum_re[l][s]);
      assign r_im_in[l] = ACC_W'(lane_sum_im[l][s]);
      assign n_in[l]    = ACC_W'(lane_norm_part[l][s]);
    end

    jmd_sqrd_tree #(
        .N(LANE_ROWS),
        .W(ACC_W)
    ) u_tree_r_re (
        .i_clk(i_clk),
        .i_in (r_re_in),
        .o_sum(tree_r_re_out[s])
    );

    jmd_sqrd_tree #(
        .N(LANE_ROWS),
        .W(ACC_W)
    ) u_tree_r_im (
        .i_clk(i_clk),
        .i_in (r_im_in),
        .o_sum(tree_r_im_out[s])
    );

    jmd_sqrd_tree #(
        .N(LANE_ROWS),
        .W(ACC_W)
    ) u_tree_n (
        .i_clk(i_clk),
        .i_in (n_in),
        .o_sum(tree_n_out[s])
    );
  end

  logic                        r_write;
  logic        [  GROUP_W-1:0] r_group;
  logic        [    COL_W-1:0] r_row;
  logic        [    COL_W-1:0] r_col       [LANE_COLS];
  logic        [LANE_COLS-1:0] r_col_valid;
  logic signed [      R_W-1:0] r_value_re  [LANE_COLS];
  logic signed [      R_W-1:0] r_value_im  [LANE_COLS];

  jmd_sqrd_accum u_accum (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_r_step     (r_step),
      .i_r_done     (r_done),
      .i_r_first    (r_first),
      .i_r_group    (tree_r_group),
      .i_r_row      (tree_r_row),
      .i_r_col      (tree_r_col),
      .i_r_col_valid(tree_r_col_valid),
      .i_r_sum_re   (tree_r_re_out),
      .i_r_sum_im   (tree_r_im_out),
      .i_n_step     (n_step),
      .i_n_done     (n_done),
      .i_n_first    (n_first),
      .i_n_col      (tree_n_col),
      .i_n_col_valid(tree_n_col_valid),
      .i_n_sum      (tree_n_out),
      .o_r_write    (r_write),
      .o_r_group    (r_group),
      .o_r_row      (r_row),
      .o_r_col      (r_col),
      .o_r_col_valid(r_col_valid),
      .o_r_re       (r_value_re),
      .o_r_im       (r_value_im),
      .o_n_valid    (o_fb_n_valid),
      .o_norm       (o_fb_norm),
      .o_n_col      (o_fb_n_col),
      .o_n_col_valid(o_fb_n_col_valid)
  );

  // q, Q^H rows and R
  jmd_sqrd_result u_result (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_q_write    (q_write),
      .i_s_write    (s_write),
      .i_prod_chunk (prod_chunk),
      .i_prod_step  (prod_step),
      .i_rnd        (lane_rnd),
      .i_r_write    (r_write),
      .i_r_group    (r_group),
      .i_r_row      (r_row),
      .i_r_col      (r_col),
      .i_r_col_valid(r_col_valid),
      .i_r_re       (r_value_re),
      .i_r_im       (r_value_im),
      .o_q_re       (q_re),
      .o_q_im       (q_im),
      .o_qh_re      (o_qh_re),
      .o_qh_im      (o_qh_im),
      .o_rg_re      (rg_re),
      .o_rg_im      (rg_im),
      .o_r_re       (r_re),
      .o_r_im       (r_im)
  );

  assign o_r_re       = r_re;
  assign o_r_im       = r_im;

  // Feedback
  assign o_fb_q_valid = q_write;
  assign o_fb_q_last  = prod_last;
  assign o_fb_s_valid = s_write;
  assign o_fb_s_last  = prod_last;
  assign o_fb_u_valid = u_write;
  assign o_fb_u_group = sum_group;
  assign o_fb_u_chunk = sum_chunk;
  assign o_fb_r_valid = r_write;
  assign o_fb_r_group = r_group;

endmodule
