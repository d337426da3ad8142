// Operand steering of the QR lanes. For the operation that jmd_sqrd_ctrl
// issues, every lane (row l, column slot s) gets its four x and y factors
// from the working matrix, q, the group's R entries or the amplitude, with
// the working entry it updates. q components of subtracted products arrive
// negated, so the lanes only ever add.
module jmd_sqrd_operand #(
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
    localparam int FACTORS   = 4,
    localparam int A_W       = jmd_pkg::QR_A_W,
    localparam int Q_W       = jmd_pkg::Q_W,
    localparam int R_W       = jmd_pkg::QR_R_W,
    localparam int X_W       = A_W,
    localparam int Y_W       = R_W
) (
    // issue
    input logic [OP_W-1:0] i_iss_op,
    input logic [CHUNK_W-1:0] i_iss_chunk,
    input logic [GROUP_W-1:0] i_iss_group,
    input logic [COL_W-1:0] i_iss_col[LANE_COLS],
    input logic [jmd_pkg::QR_Y1_W-1:0] i_iss_y1,
    input logic [SHIFT_W-1:0] i_iss_shift,
    input logic [jmd_pkg::AMP_W-1:0] i_amp,
    // sources
    input logic [ROWS-1:0][NT_MAX-1:0][A_W-1:0] i_a_re,
    input logic [ROWS-1:0][NT_MAX-1:0][A_W-1:0] i_a_im,
    input logic [ROWS-1:0][Q_W-1:0] i_q_re,
    input logic [ROWS-1:0][Q_W-1:0] i_q_im,
    input logic signed [R_W-1:0] i_rg_re[GROUPS][LANE_COLS],
    input logic signed [R_W-1:0] i_rg_im[GROUPS][LANE_COLS],
    input logic signed [R_W-1:0] i_r_re[NT_MAX][NT_MAX],
    input logic signed [R_W-1:0] i_r_im[NT_MAX][NT_MAX],
    // lane operands
    output logic signed [X_W-1:0] o_x[LANE_ROWS][LANE_COLS][FACTORS],
    output logic signed [Y_W-1:0] o_y[LANE_ROWS][LANE_COLS][FACTORS],
    output logic signed [A_W-1:0] o_a_re[LANE_ROWS][LANE_COLS],
    output logic signed [A_W-1:0] o_a_im[LANE_ROWS][LANE_COLS],
    output logic [SHIFT_W-1:0] o_shift[LANE_ROWS][LANE_COLS]
);

  import jmd_pkg::*;

  // Chunks 0 and 1 hold the rows of H and chunk 2 those of sigma I. A norm
  // or q operation takes chunks 0 and 1 together, then chunk 2.
  localparam logic [CHUNK_W-1:0] CHUNK_FEED = CHUNK_W'(0);
  localparam logic [CHUNK_W-1:0] CHUNK_SIGMA = CHUNK_W'(2);
  // A lane's four factors form two complex products
  localparam int HALVES = FACTORS / 2;
  // R' = SAT(RND(R amp, 16), 18) rounds at position 15, which is j = 1
  localparam logic [SHIFT_W-1:0] S_SHIFT = SHIFT_W'(1);

  for (genvar l = 0; l < LANE_ROWS; l++) begin : g_row
    for (genvar s = 0; s < LANE_COLS; s++) begin : g_col
      logic        [CHUNK_W-1:0] chunk_a;
      logic        [  COL_W-1:0] col;
      logic        [  ROW_W-1:0] row_a;
      logic                      use_b;
      logic signed [    A_W-1:0] aa_re;
      logic signed [    A_W-1:0] aa_im;
      logic signed [    A_W-1:0] ab_re;
      logic signed [    A_W-1:0] ab_im;
      logic signed [    X_W-1:0] qa_re;
      logic signed [    X_W-1:0] qa_im;
      logic signed [    X_W-1:0] qa_im_neg;
      logic signed [    Y_W-1:0] rg_re;
      logic signed [    Y_W-1:0] rg_im;
      logic        [  COL_W-1:0] s_col;
      logic signed [    X_W-1:0] x         [FACTORS];
      logic signed [    Y_W-1:0] y         [FACTORS];
      logic        [SHIFT_W-1:0] shift;

      always_comb begin
        case (i_iss_op)
          QR_OP_N: chunk_a = (i_iss_chunk == CHUNK_FEED) ? CHUNK_FEED : CHUNK_SIGMA;
          QR_OP_Q: chunk_a = CHUNK_W'(HALVES * (s + LANE_COLS * int'(i_iss_chunk)));
          default: chunk_a = i_iss_chunk;
        endcase
        col = i_iss_col[s];
        row_a = ROW_W'(chunk_a) * ROW_W'(LANE_ROWS) + ROW_W'(l);
        use_b = (i_iss_op == QR_OP_N && i_iss_chunk == CHUNK_FEED) ||
            (i_iss_op == QR_OP_Q && chunk_a == CHUNK_FEED);
        aa_re = i_a_re[row_a][col];
        aa_im = i_a_im[row_a][col];
        ab_re = use_b ? i_a_re[LANE_ROWS+l][col] : '0;
        ab_im = use_b ? i_a_im[LANE_ROWS+l][col] : '0;
        qa_re = X_W'($signed(i_q_re[row_a]));
        qa_im = X_W'($signed(i_q_im[row_a]));
        qa_im_neg = -qa_im;
        rg_re = i_rg_re[i_iss_group][s];
        rg_im = i_rg_im[i_iss_group][s];
        s_col = COL_W'(HALVES * (LANE_COLS * int'(i_iss_chunk) + s));
        shift = i_iss_shift;
        case (i_iss_op)
          QR_OP_R: begin
            x = '{qa_re, qa_im, qa_re, qa_im_neg};
            y = '{Y_W'(aa_re), Y_W'(aa_im), Y_W'(aa_im), Y_W'(aa_re)};
          end
          QR_OP_U: begin
            x = '{qa_re, qa_im_neg, qa_re, qa_im};
            y = '{rg_re, rg_im, rg_im, rg_re};
          end
          QR_OP_Q: begin
            x = '{aa_re, aa_im, ab_re, ab_im};
            y = '{FACTORS{Y_W'(i_iss_y1)}};
          end
          QR_OP_S: begin
            x = '{FACTORS{X_W'(i_amp)}};
            y = '{i_r_re[l][s_col], i_r_im[l][s_col], i_r_re[l][s_col+1], i_r_im[l][s_col+1]};
            shift = S_SHIFT;
          end
          default: begin
            x = '{aa_re, aa_im, ab_re, ab_im};
            y = '{Y_W'(aa_re), Y_W'(aa_im), Y_W'(ab_re), Y_W'(ab_im)};
          end
        endcase
      end

      assign o_x[l][s]     = x;
      assign o_y[l][s]     = y;
      assign o_a_re[l][s]  = aa_re;
      assign o_a_im[l][s]  = aa_im;
      assign o_shift[l][s] = shift;
    end
  end

endmodule
