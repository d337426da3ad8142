// Datapath of the QR engine: working matrix, q and R registers, the
// multiplier lanes and the column reductions.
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
    localparam int OP_W      = 3,
    localparam int A_W       = jmd_pkg::QR_A_W,
    localparam int Q_W       = jmd_pkg::Q_W,
    localparam int R_W       = jmd_pkg::QR_R_W,
    localparam int NORM_W    = jmd_pkg::QR_NORM_W,
    localparam int LOAD_W    = 4
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // job
    input  logic                             i_clear,
    input  logic        [jmd_pkg::AMP_W-1:0] i_amp,
    // channel load: four entries of column i_ld_col and up to three that
    // wrapped into the next column (rows 0 to 2, in slots 0 to 2)
    input  logic        [        LOAD_W-1:0] i_ld_valid,
    input  logic        [         ROW_W-1:0] i_ld_row        [   LOAD_W],
    input  logic        [        LOAD_W-1:0] i_ld_wrap_valid,
    input  logic        [         COL_W-1:0] i_ld_col,
    input  logic        [              31:0] i_ld_data       [   LOAD_W],
    input  logic        [              31:0] i_ld_wrap_data  [   LOAD_W],
    input  logic                             i_sigma_we,
    input  logic        [           A_W-2:0] i_sigma,
    // issue
    input  logic                             i_iss_valid,
    input  logic        [          OP_W-1:0] i_iss_op,
    input  logic        [               1:0] i_iss_chunk,
    input  logic                             i_iss_first,
    input  logic                             i_iss_last,
    input  logic        [       GROUP_W-1:0] i_iss_group,
    input  logic        [         COL_W-1:0] i_iss_col       [LANE_COLS],
    input  logic        [     LANE_COLS-1:0] i_iss_col_valid,
    input  logic        [         COL_W-1:0] i_iss_step,
    input  logic        [jmd_pkg::RSQ_W+2:0] i_iss_y1,
    input  logic        [               2:0] i_iss_shift,
    // write-back pulses
    output logic                             o_fb_q_valid,
    output logic                             o_fb_q_last,
    output logic                             o_fb_s_valid,
    output logic                             o_fb_s_last,
    output logic                             o_fb_u_valid,
    output logic        [       GROUP_W-1:0] o_fb_u_group,
    output logic        [               1:0] o_fb_u_chunk,
    output logic                             o_fb_r_valid,
    output logic        [       GROUP_W-1:0] o_fb_r_group,
    output logic                             o_fb_n_valid,
    output logic        [        NORM_W-1:0] o_fb_norm       [LANE_COLS],
    output logic        [         COL_W-1:0] o_fb_n_col      [LANE_COLS],
    output logic        [     LANE_COLS-1:0] o_fb_n_col_valid,
    // results
    output logic signed [           Q_W-1:0] o_qh_re         [   NT_MAX][NR_MAX],
    output logic signed [           Q_W-1:0] o_qh_im         [   NT_MAX][NR_MAX],
    output logic signed [           R_W-1:0] o_r_re          [   NT_MAX][NT_MAX],
    output logic signed [           R_W-1:0] o_r_im          [   NT_MAX][NT_MAX]
);

  import jmd_pkg::*;

  localparam logic [OP_W-1:0] OP_R = 3'd0;
  localparam logic [OP_W-1:0] OP_U = 3'd1;
  localparam logic [OP_W-1:0] OP_N = 3'd2;
  localparam logic [OP_W-1:0] OP_Q = 3'd3;
  localparam logic [OP_W-1:0] OP_S = 3'd4;

  localparam int CHUNKS = 3;
  localparam int X_W = A_W;
  localparam int Y_W = R_W;
  localparam int SUM_W = 40;
  localparam int ACC_W = 42;
  localparam int TREE_LEVELS = $clog2(LANE_ROWS);
  // R' = SAT(RND(R amp, 16), 18) rounds at position 15, which is j = 1
  localparam logic [2:0] S_SHIFT = 3'd1;
  localparam int R_ROUND = Q_FRAC - 1;

  if (NR_MAX != 2 * NT_MAX || LANE_COLS * NT_MAX != QR_CMUL || LANE_COLS < 1) begin : g_bad_build
    $error("jmd_sqrd_dp expects NR_MAX = 2 NT_MAX and QR_CMUL a multiple of NT_MAX");
  end

  // Pipeline tags
  typedef struct packed {
    logic [OP_W-1:0]                 op;
    logic [1:0]                      chunk;
    logic                            first;
    logic                            last;
    logic [GROUP_W-1:0]              group;
    logic [LANE_COLS-1:0][COL_W-1:0] col;
    logic [LANE_COLS-1:0]            col_valid;
    logic [COL_W-1:0]                step;
  } tag_t;

  tag_t                   iss_tag;
  tag_t                   tag_r          [          4];
  logic [            3:0] tag_valid_r;
  tag_t                   tree_r_tag_r   [TREE_LEVELS];
  logic [TREE_LEVELS-1:0] tree_r_valid_r;
  tag_t                   tree_n_tag_r   [TREE_LEVELS];
  logic [TREE_LEVELS-1:0] tree_n_valid_r;

  always_comb begin
    iss_tag.op        = i_iss_op;
    iss_tag.chunk     = i_iss_chunk;
    iss_tag.first     = i_iss_first;
    iss_tag.last      = i_iss_last;
    iss_tag.group     = i_iss_group;
    iss_tag.col_valid = i_iss_col_valid;
    iss_tag.step      = i_iss_step;
    for (int s = 0; s < LANE_COLS; s++) begin
      iss_tag.col[s] = i_iss_col[s];
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0]        <= iss_tag;
    tag_r[1]        <= tag_r[0];
    tag_r[2]        <= tag_r[1];
    tag_r[3]        <= tag_r[2];
    tree_r_tag_r[0] <= tag_r[2];
    tree_n_tag_r[0] <= tag_r[3];
    for (int level = 1; level < TREE_LEVELS; level++) begin
      tree_r_tag_r[level] <= tree_r_tag_r[level-1];
      tree_n_tag_r[level] <= tree_n_tag_r[level-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r    <= '0;
      tree_r_valid_r <= '0;
      tree_n_valid_r <= '0;
    end else begin
      tag_valid_r    <= {tag_valid_r[2:0], i_iss_valid};
      tree_r_valid_r <= {tree_r_valid_r[TREE_LEVELS-2:0], tag_valid_r[2]};
      tree_n_valid_r <= {tree_n_valid_r[TREE_LEVELS-2:0], tag_valid_r[3]};
    end
  end

  // Each stage reads only the tag fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t prod_tag;
  tag_t sum_tag;
  tag_t tree_r_tag;
  tag_t tree_n_tag;
  tag_t r_write_tag_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic prod_valid;
  logic sum_valid;
  logic tree_r_valid;
  logic tree_n_valid;

  assign prod_tag     = tag_r[1];
  assign prod_valid   = tag_valid_r[1];
  assign sum_tag      = tag_r[2];
  assign sum_valid    = tag_valid_r[2];
  assign tree_r_tag   = tree_r_tag_r[TREE_LEVELS-1];
  assign tree_r_valid = tree_r_valid_r[TREE_LEVELS-1];
  assign tree_n_tag   = tree_n_tag_r[TREE_LEVELS-1];
  assign tree_n_valid = tree_n_valid_r[TREE_LEVELS-1];

  // Storage. The working matrix and q are packed, so synthesis keeps them as
  // flops rather than inferring a memory from the indexed lane reads.
  logic        [ ROWS-1:0][NT_MAX-1:0][A_W-1:0] a_re_r;
  logic        [ ROWS-1:0][NT_MAX-1:0][A_W-1:0] a_im_r;
  logic        [ ROWS-1:0][   Q_W-1:0]          q_re_r;
  logic        [ ROWS-1:0][   Q_W-1:0]          q_im_r;
  logic signed [  Q_W-1:0]                      qh_re_r       [   NT_MAX][   NR_MAX];
  logic signed [  Q_W-1:0]                      qh_im_r       [   NT_MAX][   NR_MAX];
  logic signed [  R_W-1:0]                      rg_re_r       [   GROUPS][LANE_COLS];
  logic signed [  R_W-1:0]                      rg_im_r       [   GROUPS][LANE_COLS];
  logic signed [  R_W-1:0]                      r_re_r        [   NT_MAX][   NT_MAX];
  logic signed [  R_W-1:0]                      r_im_r        [   NT_MAX][   NT_MAX];

  // Lanes
  logic signed [  A_W-1:0]                      lane_rnd      [LANE_ROWS][LANE_COLS] [4];
  logic signed [SUM_W-1:0]                      lane_sum_re   [LANE_ROWS][LANE_COLS];
  logic signed [SUM_W-1:0]                      lane_sum_im   [LANE_ROWS][LANE_COLS];
  logic signed [  A_W-1:0]                      lane_upd_re   [LANE_ROWS][LANE_COLS];
  logic signed [  A_W-1:0]                      lane_upd_im   [LANE_ROWS][LANE_COLS];
  logic signed [SUM_W-1:0]                      lane_norm_part[LANE_ROWS][LANE_COLS];

  for (genvar l = 0; l < LANE_ROWS; l++) begin : g_row
    for (genvar s = 0; s < LANE_COLS; s++) begin : g_col
      logic        [      1:0] chunk_a;
      logic        [COL_W-1:0] col;
      logic        [ROW_W-1:0] row_a;
      logic                    use_b;
      logic signed [  A_W-1:0] aa_re;
      logic signed [  A_W-1:0] aa_im;
      logic signed [  A_W-1:0] ab_re;
      logic signed [  A_W-1:0] ab_im;
      logic signed [  X_W-1:0] qa_re;
      logic signed [  X_W-1:0] qa_im;
      logic signed [  X_W-1:0] qa_im_neg;
      logic signed [  Y_W-1:0] rg_re;
      logic signed [  Y_W-1:0] rg_im;
      logic        [COL_W-1:0] s_col;
      logic signed [  X_W-1:0] x         [4];
      logic signed [  Y_W-1:0] y         [4];
      logic        [      2:0] shift;

      // Operand steering
      always_comb begin
        case (i_iss_op)
          OP_N:    chunk_a = (i_iss_chunk == 2'd0) ? 2'd0 : 2'd2;
          OP_Q:    chunk_a = 2'(2 * (s + LANE_COLS * int'(i_iss_chunk)));
          default: chunk_a = i_iss_chunk;
        endcase
        col = i_iss_col[s];
        row_a = ROW_W'(chunk_a) * ROW_W'(LANE_ROWS) + ROW_W'(l);
        use_b = (i_iss_op == OP_N && i_iss_chunk == 2'd0) || (i_iss_op == OP_Q && chunk_a == 2'd0);
        aa_re = a_re_r[row_a][col];
        aa_im = a_im_r[row_a][col];
        ab_re = use_b ? a_re_r[LANE_ROWS+l][col] : '0;
        ab_im = use_b ? a_im_r[LANE_ROWS+l][col] : '0;
        qa_re = X_W'($signed(q_re_r[row_a]));
        qa_im = X_W'($signed(q_im_r[row_a]));
        qa_im_neg = -qa_im;
        rg_re = rg_re_r[i_iss_group][s];
        rg_im = rg_im_r[i_iss_group][s];
        s_col = COL_W'(2 * (LANE_COLS * int'(i_iss_chunk) + s));
        shift = i_iss_shift;
        case (i_iss_op)
          // The subtracted product takes a negated q component, so the lane
          // only ever adds
          OP_R: begin
            x = '{qa_re, qa_im, qa_re, qa_im_neg};
            y = '{Y_W'(aa_re), Y_W'(aa_im), Y_W'(aa_im), Y_W'(aa_re)};
          end
          OP_U: begin
            x = '{qa_re, qa_im_neg, qa_re, qa_im};
            y = '{rg_re, rg_im, rg_im, rg_re};
          end
          OP_Q: begin
            x = '{aa_re, aa_im, ab_re, ab_im};
            y = '{4{Y_W'(i_iss_y1)}};
          end
          OP_S: begin
            x = '{4{X_W'(i_amp)}};
            y = '{r_re_r[l][s_col], r_im_r[l][s_col], r_re_r[l][s_col+1], r_im_r[l][s_col+1]};
            shift = S_SHIFT;
          end
          default: begin
            x = '{aa_re, aa_im, ab_re, ab_im};
            y = '{Y_W'(aa_re), Y_W'(aa_im), Y_W'(ab_re), Y_W'(ab_im)};
          end
        endcase
      end

      jmd_sqrd_lane #(
          .X_W  (X_W),
          .Y_W  (Y_W),
          .A_W  (A_W),
          .SUM_W(SUM_W),
          .OP_W (OP_W)
      ) u_lane (
          .i_clk      (i_clk),
          .i_op       (i_iss_op),
          .i_x        (x),
          .i_y        (y),
          .i_a_re     (aa_re),
          .i_a_im     (aa_im),
          .i_shift    (shift),
          .o_rnd      (lane_rnd[l][s]),
          .o_sum_re   (lane_sum_re[l][s]),
          .o_sum_im   (lane_sum_im[l][s]),
          .o_upd_re   (lane_upd_re[l][s]),
          .o_upd_im   (lane_upd_im[l][s]),
          .o_norm_part(lane_norm_part[l][s])
      );
    end
  end

  // Working matrix
  logic u_write;

  assign u_write = sum_valid && sum_tag.op == OP_U;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ROWS; i++) begin
      for (int j = 0; j < NT_MAX; j++) begin
        if (i_clear) begin
          a_re_r[i][j] <= '0;
          a_im_r[i][j] <= '0;
        end else begin
          if (i < NR_MAX) begin
            if (i_ld_valid[i%LOAD_W] && i_ld_row[i%LOAD_W] == ROW_W'(i) &&
                i_ld_col == COL_W'(j)) begin
              a_re_r[i][j] <= A_W'($signed(i_ld_data[i%LOAD_W][15:0]));
              a_im_r[i][j] <= A_W'($signed(i_ld_data[i%LOAD_W][31:16]));
            end
            if (i < LOAD_W && i_ld_wrap_valid[i%LOAD_W] && i_ld_col + COL_W'(1) == COL_W'(j)) begin
              a_re_r[i][j] <= A_W'($signed(i_ld_wrap_data[i%LOAD_W][15:0]));
              a_im_r[i][j] <= A_W'($signed(i_ld_wrap_data[i%LOAD_W][31:16]));
            end
          end
          if (i_sigma_we && i == NR_MAX + j) begin
            a_re_r[i][j] <= A_W'(i_sigma);
          end
          for (int s = 0; s < LANE_COLS; s++) begin
            if (u_write && sum_tag.chunk == 2'(i / LANE_ROWS) && sum_tag.col_valid[s] &&
                sum_tag.col[s] == COL_W'(j)) begin
              a_re_r[i][j] <= lane_upd_re[i%LANE_ROWS][s];
              a_im_r[i][j] <= lane_upd_im[i%LANE_ROWS][s];
            end
          end
        end
      end
    end
  end

  // Column reductions
  logic signed [ACC_W-1:0] tree_r_re_out[LANE_COLS];
  logic signed [ACC_W-1:0] tree_r_im_out[LANE_COLS];
  logic signed [ACC_W-1:0] tree_n_out   [LANE_COLS];
  logic signed [ACC_W-1:0] acc_re_r     [LANE_COLS];
  logic signed [ACC_W-1:0] acc_im_r     [LANE_COLS];
  logic signed [ACC_W-1:0] acc_n_r      [LANE_COLS];
  logic signed [ACC_W-1:0] r_sum_re     [LANE_COLS];
  logic signed [ACC_W-1:0] r_sum_im     [LANE_COLS];
  logic signed [ACC_W-1:0] n_sum        [LANE_COLS];
  logic signed [ACC_W-1:0] r_final_re_r [LANE_COLS];
  logic signed [ACC_W-1:0] r_final_im_r [LANE_COLS];
  logic signed [  R_W-1:0] r_value_re   [LANE_COLS];
  logic signed [  R_W-1:0] r_value_im   [LANE_COLS];
  logic                    r_step;
  logic                    r_done;
  logic                    r_write_r;
  logic                    n_step;
  logic                    n_done;

  assign r_step = tree_r_valid && tree_r_tag.op == OP_R;
  assign r_done = r_step && tree_r_tag.last;
  assign n_step = tree_n_valid && tree_n_tag.op == OP_N;
  assign n_done = n_step && tree_n_tag.last;

  function automatic logic signed [R_W-1:0] r_saturate(input logic signed [ACC_W-1:0] sum);
    logic signed [ACC_W-1:0] shifted;
    logic signed [ACC_W-1:0] limit;
    shifted = sum >>> (R_ROUND + 1);
    limit   = ACC_W'((1 << (R_W - 1)) - 1);
    if (shifted > limit) begin
      return R_W'(limit);
    end else if (shifted < -limit) begin
      return -R_W'(limit);
    end else begin
      return shifted[R_W-1:0];
    end
  endfunction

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

    // The first chunk of R starts from 2^13, the rounding offset
    assign r_sum_re[s] = (tree_r_tag.first ? ACC_W'(1 << R_ROUND) : acc_re_r[s]) + tree_r_re_out[s];
    assign r_sum_im[s] = (tree_r_tag.first ? ACC_W'(1 << R_ROUND) : acc_im_r[s]) + tree_r_im_out[s];
    assign n_sum[s] = (tree_n_tag.first ? '0 : acc_n_r[s]) + tree_n_out[s];
    assign r_value_re[s] = r_saturate(r_final_re_r[s]);
    assign r_value_im[s] = r_saturate(r_final_im_r[s]);

    always_ff @(posedge i_clk) begin
      if (r_step) begin
        acc_re_r[s] <= r_sum_re[s];
        acc_im_r[s] <= r_sum_im[s];
      end
      if (r_done) begin
        r_final_re_r[s] <= r_sum_re[s];
        r_final_im_r[s] <= r_sum_im[s];
      end
      if (n_step) begin
        acc_n_r[s] <= n_sum[s];
      end
    end
  end

  // q, Q^H rows and R' scaling, two cycles after issue
  logic q_write;
  logic s_write;

  assign q_write = prod_valid && prod_tag.op == OP_Q;
  assign s_write = prod_valid && prod_tag.op == OP_S;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANE_ROWS; l++) begin
      for (int s = 0; s < LANE_COLS; s++) begin
        for (int half = 0; half < 2; half++) begin
          if (q_write) begin
            for (int c = 0; c < CHUNKS; c++) begin
              if (c == 2 * (s + LANE_COLS * int'(prod_tag.chunk)) + half) begin
                q_re_r[c*LANE_ROWS+l] <= Q_W'(lane_rnd[l][s][2*half]);
                q_im_r[c*LANE_ROWS+l] <= Q_W'(lane_rnd[l][s][2*half+1]);
                if (c < 2) begin
                  qh_re_r[prod_tag.step][c*LANE_ROWS+l] <= Q_W'(lane_rnd[l][s][2*half]);
                  qh_im_r[prod_tag.step][c*LANE_ROWS+l] <= Q_W'(lane_rnd[l][s][2*half+1]);
                end
              end
            end
          end
          if (s_write) begin
            r_re_r[l][2*(LANE_COLS*prod_tag.chunk+s)+half] <= R_W'(lane_rnd[l][s][2*half]);
            r_im_r[l][2*(LANE_COLS*prod_tag.chunk+s)+half] <= R_W'(lane_rnd[l][s][2*half+1]);
          end
        end
      end
    end
    if (r_write_r) begin
      for (int s = 0; s < LANE_COLS; s++) begin
        rg_re_r[r_write_tag_r.group][s] <= r_value_re[s];
        rg_im_r[r_write_tag_r.group][s] <= r_value_im[s];
        if (r_write_tag_r.col_valid[s]) begin
          r_re_r[r_write_tag_r.step][r_write_tag_r.col[s]] <= r_value_re[s];
          r_im_r[r_write_tag_r.step][r_write_tag_r.col[s]] <= r_value_im[s];
        end
      end
    end
  end

  // Finished R entries are saturated and written a cycle after the last
  // chunk is summed, so the wide sum and the saturation sit in separate
  // stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_write_r <= 1'b0;
    end else begin
      r_write_r <= r_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_done) begin
      r_write_tag_r <= tree_r_tag;
    end
  end

  // Norms out
  logic                 fb_n_valid_r;
  logic [   NORM_W-1:0] fb_norm_r        [LANE_COLS];
  logic [    COL_W-1:0] fb_n_col_r       [LANE_COLS];
  logic [LANE_COLS-1:0] fb_n_col_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fb_n_valid_r <= 1'b0;
    end else begin
      fb_n_valid_r <= n_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (n_done) begin
      for (int s = 0; s < LANE_COLS; s++) begin
        fb_norm_r[s]  <= NORM_W'(n_sum[s]);
        fb_n_col_r[s] <= tree_n_tag.col[s];
      end
      fb_n_col_valid_r <= tree_n_tag.col_valid;
    end
  end

  // Feedback
  assign o_fb_q_valid     = q_write;
  assign o_fb_q_last      = prod_tag.last;
  assign o_fb_s_valid     = s_write;
  assign o_fb_s_last      = prod_tag.last;
  assign o_fb_u_valid     = u_write;
  assign o_fb_u_group     = sum_tag.group;
  assign o_fb_u_chunk     = sum_tag.chunk;
  assign o_fb_r_valid     = r_write_r;
  assign o_fb_r_group     = r_write_tag_r.group;
  assign o_fb_n_valid     = fb_n_valid_r;
  assign o_fb_norm        = fb_norm_r;
  assign o_fb_n_col       = fb_n_col_r;
  assign o_fb_n_col_valid = fb_n_col_valid_r;

  assign o_qh_re          = qh_re_r;
  assign o_qh_im          = qh_im_r;
  assign o_r_re           = r_re_r;
  assign o_r_im           = r_im_r;

`ifndef SYNTHESIS
  a_r_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(r_write_r && s_write));

  a_update_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(u_write && (i_ld_valid != '0 || i_ld_wrap_valid != '0 || i_sigma_we)));
`endif

endmodule
