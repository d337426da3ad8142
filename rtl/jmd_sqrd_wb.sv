// Store entries of the QR result, selected by write-back index: the two
// Q^H halves, the row store of each level stage, then the soft store.
module jmd_sqrd_wb #(
    localparam int NT_MAX     = jmd_pkg::NT_MAX,
    localparam int NR_MAX     = jmd_pkg::NR_MAX,
    localparam int NUM_LEVELS = jmd_pkg::NUM_LEVELS,
    localparam int COL_W      = $clog2(NT_MAX),
    localparam int INDEX_W    = $clog2(jmd_pkg::QR_WRITES)
) (
    input  logic        [           INDEX_W-1:0] i_index,
    input  logic        [     jmd_pkg::NT_W-1:0] i_nt,
    input  logic        [  jmd_pkg::CLAMP_W-1:0] i_clamp,
    input  logic signed [      jmd_pkg::Q_W-1:0] i_qh_re  [NT_MAX][NR_MAX],
    input  logic signed [      jmd_pkg::Q_W-1:0] i_qh_im  [NT_MAX][NR_MAX],
    input  logic signed [   jmd_pkg::QR_R_W-1:0] i_r_re   [NT_MAX][NT_MAX],
    input  logic signed [   jmd_pkg::QR_R_W-1:0] i_r_im   [NT_MAX][NT_MAX],
    input  logic        [      jmd_pkg::R_W-1:0] i_rd     [NT_MAX],
    input  logic        [     jmd_pkg::R2_W-1:0] i_rd2    [NT_MAX],
    input  logic        [             COL_W-1:0] i_pos    [NT_MAX],
    input  logic        [jmd_pkg::SCALE_M_W-1:0] i_scale_m,
    input  logic        [jmd_pkg::SCALE_S_W-1:0] i_scale_s,
    output logic        [  jmd_pkg::STORE_W-1:0] o_store,
    output logic                                 o_half,
    output logic        [jmd_pkg::QH_HALF_W-1:0] o_data,
    output logic                                 o_last
);

  import jmd_pkg::*;

  localparam int HALF_ROWS = NT_MAX / 2;
  localparam int QH_WORD_W = 2 * Q_W;
  localparam int INDEX_ROWS = 2;
  localparam int INDEX_SOFT = QR_WRITES - 1;
  // Row store of stage 0 is the store after Q^H
  localparam int STORE_ROWS = STORE_QH + 1;

  // User of each sorted stream
  logic [COL_W-1:0] user[NT_MAX];

  always_comb begin
    for (int k = 0; k < NT_MAX; k++) begin
      user[k] = '0;
      for (int c = 0; c < NT_MAX; c++) begin
        if (i_pos[c] == COL_W'(k)) begin
          user[k] = COL_W'(c);
        end
      end
    end
  end

  // Q^H half, conjugating q
  logic                 half;
  logic [QH_HALF_W-1:0] qh_data;

  assign half = i_index[0];

  always_comb begin
    qh_data = '0;
    for (int row = 0; row < HALF_ROWS; row++) begin
      for (int i = 0; i < NR_MAX; i++) begin
        logic [LVL_W:0] k;
        k = (LVL_W + 1)'(row) + (half ? (LVL_W + 1)'(HALF_ROWS) : '0);
        if (k < (LVL_W + 1)'(i_nt)) begin
          qh_data[QH_WORD_W*(row*NR_MAX+i)+:QH_WORD_W] = {
            -i_qh_im[k[COL_W-1:0]][i], i_qh_re[k[COL_W-1:0]][i]
          };
        end
      end
    end
  end

  // Row store of level stage (index - 2), real row NUM_LEVELS - 1 - stage
  logic        [LVL_W-1:0] row;
  logic        [COL_W-1:0] row_k;
  logic signed [  R_W-1:0] entry_re [NUM_LEVELS];
  logic signed [  R_W-1:0] entry_im [NUM_LEVELS];
  r_row_t                  row_data;

  assign row   = LVL_W'(NUM_LEVELS - 1) - LVL_W'(i_index - INDEX_W'(INDEX_ROWS));
  assign row_k = row[LVL_W-1:1];

  always_comb begin
    for (int j = 0; j < NUM_LEVELS; j++) begin
      entry_re[j] = R_W'(i_r_re[row_k][user[j/2]]);
      entry_im[j] = R_W'(i_r_im[row_k][user[j/2]]);
    end
  end

  always_comb begin
    row_data = '0;
    if ((LVL_W + 1)'(row) < (LVL_W + 1)'(2 * i_nt)) begin
      row_data.rd  = i_rd[row_k];
      row_data.rd2 = i_rd2[row_k];
      for (int j = 0; j < NUM_LEVELS; j++) begin
        if (j / 2 > int'(row_k) && j / 2 < int'(i_nt)) begin
          case ({
            row[0], j[0]
          })
            2'b00:   row_data.u[j] = entry_re[j];
            2'b01:   row_data.u[j] = -entry_im[j];
            2'b10:   row_data.u[j] = entry_im[j];
            default: row_data.u[j] = entry_re[j];
          endcase
        end
      end
    end
  end

  // Soft store
  soft_par_t soft_data;

  always_comb begin
    soft_data = '0;
    for (int k = 0; k < NT_MAX; k++) begin
      if (k < int'(i_nt)) begin
        soft_data.perm[k] = NT_W'(user[k]);
      end
    end
    soft_data.scale_m = i_scale_m;
    soft_data.scale_s = i_scale_s;
    soft_data.clamp   = i_clamp;
  end

  // Selection
  always_comb begin
    o_half = 1'b0;
    o_last = 1'b0;
    if (i_index < INDEX_W'(INDEX_ROWS)) begin
      o_store = STORE_W'(STORE_QH);
      o_half  = half;
      o_data  = qh_data;
    end else if (i_index < INDEX_W'(INDEX_SOFT)) begin
      o_store = STORE_W'(i_index - INDEX_W'(INDEX_ROWS - STORE_ROWS));
      o_data  = QH_HALF_W'(row_data);
    end else begin
      o_store = STORE_W'(STORE_SOFT);
      o_data  = QH_HALF_W'(soft_data);
      o_last  = 1'b1;
    end
  end

endmodule
