// MMSE sorted QR engine: reads a granted job's channel block from the job
// queue's buffer and writes Q^H, the real R rows and the soft-output
// parameters into the channel-state bank.
//
// Every step picks the minimum-norm column, computes q and pushes the other
// columns, in groups of QR_CMUL / NT_MAX, through R entries, updates and new
// norms on all lanes, each operation going out as soon as its input is
// written.
module jmd_sqrd (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_job_start,
    input  jmd_pkg::qr_job_t                             i_job,
    output logic                                         o_qr_ready,
    output logic                                         o_hbuf_rd,
    output logic             [       jmd_pkg::CTX_W-1:0] o_hbuf_rd_ctx,
    output logic             [jmd_pkg::HBUF_INDEX_W-1:0] o_hbuf_rd_beat,
    input  logic             [      jmd_pkg::AXI_DW-1:0] i_hbuf_rd_data,
    output logic                                         o_hbuf_free,
    output logic             [       jmd_pkg::CTX_W-1:0] o_hbuf_free_ctx,
    output logic                                         o_wr_valid,
    input  logic                                         i_wr_ready,
    output logic             [     jmd_pkg::STORE_W-1:0] o_wr_store,
    output logic             [       jmd_pkg::CTX_W-1:0] o_wr_ctx,
    output logic                                         o_wr_bank,
    output logic                                         o_wr_half,
    output logic             [   jmd_pkg::QH_HALF_W-1:0] o_wr_data,
    output logic                                         o_done,
    output logic             [       jmd_pkg::CTX_W-1:0] o_done_ctx,
    output logic                                         o_done_bank,
    output logic             [ jmd_pkg::QR_CYCLES_W-1:0] o_done_cycles,
    input  logic             [     jmd_pkg::EPOCH_W-1:0] i_ctx_epoch    [jmd_pkg::NUM_CTX],
    output logic             [     jmd_pkg::NUM_CTX-1:0] o_ctx_busy
);

  import jmd_pkg::*;

  localparam int LANE_COLS = QR_CMUL / NT_MAX;
  localparam int ROWS = NR_MAX + NT_MAX;
  localparam int ROW_W = $clog2(ROWS);
  localparam int COL_W = $clog2(NT_MAX);
  localparam int GROUPS = NT_MAX / LANE_COLS;
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int LOAD_W = HBUF_BEAT_ENTRIES;
  localparam int WB_INDEX_W = $clog2(QR_WRITES);

  // Job control
  logic                   engine_start;
  logic [       NR_W-1:0] start_nr;
  logic [       NT_W-1:0] start_nt;
  logic                   engine_busy;
  logic [      CTX_W-1:0] job_ctx;
  logic                   job_bank;
  logic [       NR_W-1:0] job_nr;
  logic [       NT_W-1:0] job_nt;
  logic [LLR_SCALE_W-1:0] job_llr_scale;
  logic [    CLAMP_W-1:0] job_clamp;
  logic [      AMP_W-1:0] amp;
  logic                   sigma_valid;
  logic                   sigma_done;
  logic                   qr_done;
  logic                   scalar_busy;
  logic                   load_done;
  logic [ WB_INDEX_W-1:0] wb_index;
  logic [    STORE_W-1:0] wb_store;
  logic                   wb_half;
  logic [  QH_HALF_W-1:0] wb_data;
  logic                   wb_last;

  jmd_sqrd_job u_job (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_start  (i_job_start),
      .i_job        (i_job),
      .o_qr_ready   (o_qr_ready),
      .i_ctx_epoch  (i_ctx_epoch),
      .o_ctx_busy   (o_ctx_busy),
      .o_start      (engine_start),
      .o_start_nr   (start_nr),
      .o_start_nt   (start_nt),
      .o_busy       (engine_busy),
      .o_ctx        (job_ctx),
      .o_bank       (job_bank),
      .o_nr         (job_nr),
      .o_nt         (job_nt),
      .o_llr_scale  (job_llr_scale),
      .o_clamp      (job_clamp),
      .o_amp        (amp),
      .i_sigma_valid(sigma_valid),
      .o_sigma_done (sigma_done),
      .i_qr_done    (qr_done),
      .i_scalar_busy(scalar_busy),
      .i_load_done  (load_done),
      .o_wb_index   (wb_index),
      .i_wb_store   (wb_store),
      .i_wb_half    (wb_half),
      .i_wb_data    (wb_data),
      .i_wb_last    (wb_last),
      .o_wr_valid   (o_wr_valid),
      .i_wr_ready   (i_wr_ready),
      .o_wr_store   (o_wr_store),
      .o_wr_half    (o_wr_half),
      .o_wr_data    (o_wr_data),
      .o_done       (o_done),
      .o_done_cycles(o_done_cycles)
  );

  assign o_hbuf_rd_ctx   = job_ctx;
  assign o_hbuf_free_ctx = job_ctx;
  assign o_wr_ctx        = job_ctx;
  assign o_wr_bank       = job_bank;
  assign o_done_ctx      = job_ctx;
  assign o_done_bank     = job_bank;

  // Channel load and the shared reciprocal square root
  logic [   LOAD_W-1:0] ld_valid;
  logic [    ROW_W-1:0] ld_row          [LOAD_W];
  logic [   LOAD_W-1:0] ld_wrap_valid;
  logic [    COL_W-1:0] ld_col;
  logic [ H_WORD_W-1:0] ld_data         [LOAD_W];
  logic [ H_WORD_W-1:0] ld_wrap_data    [LOAD_W];
  logic [      COL_W:0] cols_loaded;
  logic [     NV_W-1:0] nv;
  logic                 pivot_rsq_valid;
  logic [QR_NORM_W-1:0] pivot_rsq_x;
  logic                 rsq_in_valid;
  logic [QR_NORM_W-1:0] rsq_in_x;
  logic                 rsq_in_tag;
  logic                 rsq_valid;
  logic                 rsq_tag;
  logic                 rsq_noise;
  logic                 rsq_pivot;
  logic [ RSQ_SH_W-1:0] rsq_sh;
  logic [    RSQ_W-1:0] rsq_f;
  logic [    RSQ_W-1:0] rsq_y1;

  jmd_sqrd_load u_load (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (engine_start),
      .i_start_nr       (start_nr),
      .i_start_nt       (start_nt),
      .i_nr             (job_nr),
      .i_nt             ((COL_W + 1)'(job_nt)),
      .o_hbuf_rd        (o_hbuf_rd),
      .o_hbuf_rd_beat   (o_hbuf_rd_beat),
      .i_hbuf_rd_data   (i_hbuf_rd_data),
      .o_hbuf_free      (o_hbuf_free),
      .o_load_done      (load_done),
      .o_ld_valid       (ld_valid),
      .o_ld_row         (ld_row),
      .o_ld_wrap_valid  (ld_wrap_valid),
      .o_ld_col         (ld_col),
      .o_ld_data        (ld_data),
      .o_ld_wrap_data   (ld_wrap_data),
      .o_cols_loaded    (cols_loaded),
      .o_nv             (nv),
      .i_pivot_rsq_valid(pivot_rsq_valid),
      .i_pivot_rsq_x    (pivot_rsq_x),
      .o_rsq_valid      (rsq_in_valid),
      .o_rsq_x          (rsq_in_x),
      .o_rsq_tag        (rsq_in_tag),
      .i_rsq_valid      (rsq_valid),
      .i_rsq_tag        (rsq_tag),
      .o_rsq_noise      (rsq_noise),
      .o_rsq_pivot      (rsq_pivot)
  );

  jmd_rsqrt #(
      .TAG_W(1)
  ) u_rsqrt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rsq_in_valid),
      .i_x    (rsq_in_x),
      .i_tag  (rsq_in_tag),
      .o_valid(rsq_valid),
      .o_sh   (rsq_sh),
      .o_f    (rsq_f),
      .o_y1   (rsq_y1),
      .o_tag  (rsq_tag)
  );

  // Sigma, soft-output scale and the scaled diagonal
  logic [   QR_A_W-2:0] sigma;
  logic [SCALE_M_W-1:0] scale_m;
  logic [SCALE_S_W-1:0] scale_s;
  logic [      R_W-1:0] rd        [NT_MAX];
  logic [     R2_W-1:0] rd2       [NT_MAX];
  logic [    COL_W-1:0] step;
  logic                 deficient;

  jmd_sqrd_scalar u_scalar (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_amp           (amp),
      .i_llr_scale     (job_llr_scale),
      .i_sh            (rsq_sh),
      .i_f             (rsq_f),
      .i_y1            (rsq_y1),
      .i_nv_valid      (rsq_noise),
      .i_nv            (nv),
      .o_sigma_valid   (sigma_valid),
      .o_sigma         (sigma),
      .o_scale_m       (scale_m),
      .o_scale_s       (scale_s),
      .i_diag_valid    (rsq_pivot),
      .i_diag_step     (step),
      .i_diag_deficient(deficient),
      .o_rd            (rd),
      .o_rd2           (rd2),
      .o_busy          (scalar_busy)
  );

  // Sequencer and datapath
  logic                         iss_valid;
  logic        [   QR_OP_W-1:0] iss_op;
  logic        [QR_CHUNK_W-1:0] iss_chunk;
  logic                         iss_first;
  logic                         iss_last;
  logic        [   GROUP_W-1:0] iss_group;
  logic        [     COL_W-1:0] iss_col        [LANE_COLS];
  logic        [ LANE_COLS-1:0] iss_col_valid;
  logic        [   QR_Y1_W-1:0] iss_y1;
  logic        [QR_SHIFT_W-1:0] iss_shift;
  logic                         fb_q_valid;
  logic                         fb_q_last;
  logic                         fb_s_valid;
  logic                         fb_s_last;
  logic                         fb_u_valid;
  logic        [   GROUP_W-1:0] fb_u_group;
  logic        [QR_CHUNK_W-1:0] fb_u_chunk;
  logic                         fb_r_valid;
  logic        [   GROUP_W-1:0] fb_r_group;
  logic                         fb_n_valid;
  logic        [ QR_NORM_W-1:0] fb_norm        [LANE_COLS];
  logic        [     COL_W-1:0] fb_n_col       [LANE_COLS];
  logic        [ LANE_COLS-1:0] fb_n_col_valid;
  logic        [     COL_W-1:0] pos            [   NT_MAX];
  logic signed [       Q_W-1:0] qh_re          [   NT_MAX] [NR_MAX];
  logic signed [       Q_W-1:0] qh_im          [   NT_MAX] [NR_MAX];
  logic signed [    QR_R_W-1:0] r_re           [   NT_MAX] [NT_MAX];
  logic signed [    QR_R_W-1:0] r_im           [   NT_MAX] [NT_MAX];

  jmd_sqrd_ctrl u_ctrl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (engine_start),
      .i_nt            (start_nt),
      .i_cols_loaded   (cols_loaded),
      .i_sigma_done    (sigma_done),
      .o_done          (qr_done),
      .o_pos           (pos),
      .o_rsq_valid     (pivot_rsq_valid),
      .o_rsq_x         (pivot_rsq_x),
      .i_rsq_valid     (rsq_pivot),
      .i_rsq_sh_half   (rsq_sh[RSQ_SH_W-1:1]),
      .i_rsq_y1        (rsq_y1),
      .o_step          (step),
      .o_deficient     (deficient),
      .o_iss_valid     (iss_valid),
      .o_iss_op        (iss_op),
      .o_iss_chunk     (iss_chunk),
      .o_iss_first     (iss_first),
      .o_iss_last      (iss_last),
      .o_iss_group     (iss_group),
      .o_iss_col       (iss_col),
      .o_iss_col_valid (iss_col_valid),
      .o_iss_y1        (iss_y1),
      .o_iss_shift     (iss_shift),
      .i_fb_q_valid    (fb_q_valid),
      .i_fb_q_last     (fb_q_last),
      .i_fb_s_valid    (fb_s_valid),
      .i_fb_s_last     (fb_s_last),
      .i_fb_u_valid    (fb_u_valid),
      .i_fb_u_group    (fb_u_group),
      .i_fb_u_chunk    (fb_u_chunk),
      .i_fb_r_valid    (fb_r_valid),
      .i_fb_r_group    (fb_r_group),
      .i_fb_n_valid    (fb_n_valid),
      .i_fb_norm       (fb_norm),
      .i_fb_n_col      (fb_n_col),
      .i_fb_n_col_valid(fb_n_col_valid)
  );

  jmd_sqrd_dp u_dp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (engine_start),
      .i_amp           (amp),
      .i_ld_valid      (ld_valid),
      .i_ld_row        (ld_row),
      .i_ld_wrap_valid (ld_wrap_valid),
      .i_ld_col        (ld_col),
      .i_ld_data       (ld_data),
      .i_ld_wrap_data  (ld_wrap_data),
      .i_sigma_we      (sigma_valid),
      .i_sigma         (sigma),
      .i_iss_valid     (iss_valid),
      .i_iss_op        (iss_op),
      .i_iss_chunk     (iss_chunk),
      .i_iss_first     (iss_first),
      .i_iss_last      (iss_last),
      .i_iss_group     (iss_group),
      .i_iss_col       (iss_col),
      .i_iss_col_valid (iss_col_valid),
      .i_iss_step      (step),
      .i_iss_y1        (iss_y1),
      .i_iss_shift     (iss_shift),
      .o_fb_q_valid    (fb_q_valid),
      .o_fb_q_last     (fb_q_last),
      .o_fb_s_valid    (fb_s_valid),
      .o_fb_s_last     (fb_s_last),
      .o_fb_u_valid    (fb_u_valid),
      .o_fb_u_group    (fb_u_group),
      .o_fb_u_chunk    (fb_u_chunk),
      .o_fb_r_valid    (fb_r_valid),
      .o_fb_r_group    (fb_r_group),
      .o_fb_n_valid    (fb_n_valid),
      .o_fb_norm       (fb_norm),
      .o_fb_n_col      (fb_n_col),
      .o_fb_n_col_valid(fb_n_col_valid),
      .o_qh_re         (qh_re),
      .o_qh_im         (qh_im),
      .o_r_re          (r_re),
      .o_r_im          (r_im)
  );

  // Store entries by write-back index
  jmd_sqrd_wb u_wb (
      .i_index  (wb_index),
      .i_nt     (job_nt),
      .i_clamp  (job_clamp),
      .i_qh_re  (qh_re),
      .i_qh_im  (qh_im),
      .i_r_re   (r_re),
      .i_r_im   (r_im),
      .i_rd     (rd),
      .i_rd2    (rd2),
      .i_pos    (pos),
      .i_scale_m(scale_m),
      .i_scale_s(scale_s),
      .o_store  (wb_store),
      .o_half   (wb_half),
      .o_data   (wb_data),
      .o_last   (wb_last)
  );

`ifndef SYNTHESIS
  a_free_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hbuf_free |-> engine_busy);
`endif

endmodule
