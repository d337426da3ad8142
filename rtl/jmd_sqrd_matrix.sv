// Working matrix of the QR engine, the (Nr + Nt) x Nt augmented channel
// [H; sigma I] in flops. It is cleared at job start, the channel load writes
// the rows of H, sigma goes onto the diagonal below them, and the lanes write
// updated entries back three cycles after an update issue. Loads and updates
// never meet, because updates start only after the last column is in.
module jmd_sqrd_matrix #(
    localparam int NT_MAX    = jmd_pkg::NT_MAX,
    localparam int NR_MAX    = jmd_pkg::NR_MAX,
    localparam int LANE_ROWS = NT_MAX,
    localparam int LANE_COLS = jmd_pkg::QR_CMUL / NT_MAX,
    localparam int ROWS      = NR_MAX + NT_MAX,
    localparam int ROW_W     = $clog2(ROWS),
    localparam int COL_W     = $clog2(NT_MAX),
    localparam int CHUNK_W   = jmd_pkg::QR_CHUNK_W,
    localparam int A_W       = jmd_pkg::QR_A_W,
    localparam int WORD_W    = jmd_pkg::H_WORD_W,
    localparam int LOAD_W    = jmd_pkg::HBUF_BEAT_ENTRIES
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_clear,
    // channel load
    input  logic        [   LOAD_W-1:0]                      i_ld_valid,
    input  logic        [    ROW_W-1:0]                      i_ld_row       [   LOAD_W],
    input  logic        [   LOAD_W-1:0]                      i_ld_wrap_valid,
    input  logic        [    COL_W-1:0]                      i_ld_col,
    input  logic        [   WORD_W-1:0]                      i_ld_data      [   LOAD_W],
    input  logic        [   WORD_W-1:0]                      i_ld_wrap_data [   LOAD_W],
    input  logic                                             i_sigma_we,
    input  logic        [      A_W-2:0]                      i_sigma,
    // lane updates
    input  logic                                             i_u_write,
    input  logic        [  CHUNK_W-1:0]                      i_u_chunk,
    input  logic        [    COL_W-1:0]                      i_u_col        [LANE_COLS],
    input  logic        [LANE_COLS-1:0]                      i_u_col_valid,
    input  logic signed [      A_W-1:0]                      i_upd_re       [LANE_ROWS][LANE_COLS],
    input  logic signed [      A_W-1:0]                      i_upd_im       [LANE_ROWS][LANE_COLS],
    // matrix
    output logic        [     ROWS-1:0][NT_MAX-1:0][A_W-1:0] o_a_re,
    output logic        [     ROWS-1:0][NT_MAX-1:0][A_W-1:0] o_a_im
);

  import jmd_pkg::*;

  localparam int IM_LSB = SAMPLE_W;

  // Packed, so synthesis keeps the matrix as flops rather than inferring a
  // memory from the indexed lane reads
  logic [ROWS-1:0][NT_MAX-1:0][A_W-1:0] a_re_r;
  logic [ROWS-1:0][NT_MAX-1:0][A_W-1:0] a_im_r;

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
              a_re_r[i][j] <= A_W'($signed(i_ld_data[i%LOAD_W][SAMPLE_W-1:0]));
              a_im_r[i][j] <= A_W'($signed(i_ld_data[i%LOAD_W][IM_LSB+:SAMPLE_W]));
            end
            if (i < LOAD_W && i_ld_wrap_valid[i%LOAD_W] && i_ld_col + COL_W'(1) == COL_W'(j)) begin
              a_re_r[i][j] <= A_W'($signed(i_ld_wrap_data[i%LOAD_W][SAMPLE_W-1:0]));
              a_im_r[i][j] <= A_W'($signed(i_ld_wrap_data[i%LOAD_W][IM_LSB+:SAMPLE_W]));
            end
          end
          if (i_sigma_we && i == NR_MAX + j) begin
            a_re_r[i][j] <= A_W'(i_sigma);
          end
          for (int s = 0; s < LANE_COLS; s++) begin
            if (i_u_write && i_u_chunk == CHUNK_W'(i / LANE_ROWS) && i_u_col_valid[s] &&
                i_u_col[s] == COL_W'(j)) begin
              a_re_r[i][j] <= i_upd_re[i%LANE_ROWS][s];
              a_im_r[i][j] <= i_upd_im[i%LANE_ROWS][s];
            end
          end
        end
      end
    end
  end

  assign o_a_re = a_re_r;
  assign o_a_im = a_im_r;

`ifndef SYNTHESIS
  a_update_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_u_write && (i_ld_valid != '0 || i_ld_wrap_valid != '0 || i_sigma_we)));
`endif

endmodule
