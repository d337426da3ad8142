// Result registers of the QR engine: the q column of the current step, the
// Q^H rows, the R entries of the current column groups and the full R. q and
// the scaled R' come from the lanes' rounded products two cycles after issue,
// and finished R entries from jmd_sqrd_accum. R' scaling and a finished R
// entry never write in the same cycle.
module jmd_sqrd_result #(
    localparam int NT_MAX    = jmd_pkg::NT_MAX,
    localparam int NR_MAX    = jmd_pkg::NR_MAX,
    localparam int LANE_ROWS = NT_MAX,
    localparam int LANE_COLS = jmd_pkg::QR_CMUL / NT_MAX,
    localparam int ROWS      = NR_MAX + NT_MAX,
    localparam int COL_W     = $clog2(NT_MAX),
    localparam int GROUPS    = NT_MAX / LANE_COLS,
    localparam int GROUP_W   = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int CHUNK_W   = jmd_pkg::QR_CHUNK_W,
    localparam int CHUNKS    = jmd_pkg::QR_CHUNKS,
    localparam int FACTORS   = 4,
    localparam int A_W       = jmd_pkg::QR_A_W,
    localparam int Q_W       = jmd_pkg::Q_W,
    localparam int R_W       = jmd_pkg::QR_R_W
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // rounded products
    input  logic                                 i_q_write,
    input  logic                                 i_s_write,
    input  logic        [  CHUNK_W-1:0]          i_prod_chunk,
    input  logic        [    COL_W-1:0]          i_prod_step,
    input  logic signed [      A_W-1:0]          i_rnd        [LANE_ROWS][LANE_COLS][FACTORS],
    // finished R entries
    input  logic                                 i_r_write,
    input  logic        [  GROUP_W-1:0]          i_r_group,
    input  logic        [    COL_W-1:0]          i_r_row,
    input  logic        [    COL_W-1:0]          i_r_col      [LANE_COLS],
    input  logic        [LANE_COLS-1:0]          i_r_col_valid,
    input  logic signed [      R_W-1:0]          i_r_re       [LANE_COLS],
    input  logic signed [      R_W-1:0]          i_r_im       [LANE_COLS],
    // results
    output logic        [     ROWS-1:0][Q_W-1:0] o_q_re,
    output logic        [     ROWS-1:0][Q_W-1:0] o_q_im,
    output logic signed [      Q_W-1:0]          o_qh_re      [   NT_MAX][   NR_MAX],
    output logic signed [      Q_W-1:0]          o_qh_im      [   NT_MAX][   NR_MAX],
    output logic signed [      R_W-1:0]          o_rg_re      [   GROUPS][LANE_COLS],
    output logic signed [      R_W-1:0]          o_rg_im      [   GROUPS][LANE_COLS],
    output logic signed [      R_W-1:0]          o_r_re       [   NT_MAX][   NT_MAX],
    output logic signed [      R_W-1:0]          o_r_im       [   NT_MAX][   NT_MAX]
);

  // A lane's four products are two complex values, real part first
  localparam int HALVES = FACTORS / 2;
  localparam int FEED_CHUNKS = NR_MAX / LANE_ROWS;

  // q is packed, so synthesis keeps it as flops rather than inferring a
  // memory from the indexed lane reads
  logic        [ROWS-1:0][Q_W-1:0] q_re_r;
  logic        [ROWS-1:0][Q_W-1:0] q_im_r;
  logic signed [ Q_W-1:0]          qh_re_r[NT_MAX][   NR_MAX];
  logic signed [ Q_W-1:0]          qh_im_r[NT_MAX][   NR_MAX];
  logic signed [ R_W-1:0]          rg_re_r[GROUPS][LANE_COLS];
  logic signed [ R_W-1:0]          rg_im_r[GROUPS][LANE_COLS];
  logic signed [ R_W-1:0]          r_re_r [NT_MAX][   NT_MAX];
  logic signed [ R_W-1:0]          r_im_r [NT_MAX][   NT_MAX];

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANE_ROWS; l++) begin
      for (int s = 0; s < LANE_COLS; s++) begin
        for (int half = 0; half < HALVES; half++) begin
          if (i_q_write) begin
            for (int c = 0; c < CHUNKS; c++) begin
              if (c == HALVES * (s + LANE_COLS * int'(i_prod_chunk)) + half) begin
                q_re_r[c*LANE_ROWS+l] <= Q_W'(i_rnd[l][s][2*half]);
                q_im_r[c*LANE_ROWS+l] <= Q_W'(i_rnd[l][s][2*half+1]);
                if (c < FEED_CHUNKS) begin
                  qh_re_r[i_prod_step][c*LANE_ROWS+l] <= Q_W'(i_rnd[l][s][2*half]);
                  qh_im_r[i_prod_step][c*LANE_ROWS+l] <= Q_W'(i_rnd[l][s][2*half+1]);
                end
              end
            end
          end
          if (i_s_write) begin
            r_re_r[l][HALVES*(LANE_COLS*i_prod_chunk+s)+half] <= R_W'(i_rnd[l][s][2*half]);
            r_im_r[l][HALVES*(LANE_COLS*i_prod_chunk+s)+half] <= R_W'(i_rnd[l][s][2*half+1]);
          end
        end
      end
    end
    if (i_r_write) begin
      for (int s = 0; s < LANE_COLS; s++) begin
        rg_re_r[i_r_group][s] <= i_r_re[s];
        rg_im_r[i_r_group][s] <= i_r_im[s];
        if (i_r_col_valid[s]) begin
          r_re_r[i_r_row][i_r_col[s]] <= i_r_re[s];
          r_im_r[i_r_row][i_r_col[s]] <= i_r_im[s];
        end
      end
    end
  end

  assign o_q_re  = q_re_r;
  assign o_q_im  = q_im_r;
  assign o_qh_re = qh_re_r;
  assign o_qh_im = qh_im_r;
  assign o_rg_re = rg_re_r;
  assign o_rg_im = rg_im_r;
  assign o_r_re  = r_re_r;
  assign o_r_im  = r_im_r;

`ifndef SYNTHESIS
  a_r_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_r_write && i_s_write));
`endif

endmodule
