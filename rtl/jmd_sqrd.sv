// MMSE sorted QR engine: reads a granted job's channel block from the job
// queue's buffer and writes Q^H, the real R rows and the soft-output
// parameters into the channel-state bank.
//
// Every step picks the minimum-norm column, computes q and pushes the other
// columns, in groups of QR_CMUL / NT_MAX, through R entries, updates and new
// norms on all lanes, each operation going out as soon as its input is
// written.
module jmd_sqrd (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_job_start,
    input  jmd_pkg::qr_job_t                          i_job,
    output logic                                      o_qr_ready,
    output logic                                      o_hbuf_rd,
    output logic             [    jmd_pkg::CTX_W-1:0] o_hbuf_rd_ctx,
    output logic             [                   5:0] o_hbuf_rd_beat,
    input  logic             [   jmd_pkg::AXI_DW-1:0] i_hbuf_rd_data,
    output logic                                      o_hbuf_free,
    output logic             [    jmd_pkg::CTX_W-1:0] o_hbuf_free_ctx,
    output logic                                      o_wr_valid,
    input  logic                                      i_wr_ready,
    output logic             [    jmd_pkg::LVL_W+1:0] o_wr_store,
    output logic             [    jmd_pkg::CTX_W-1:0] o_wr_ctx,
    output logic                                      o_wr_bank,
    output logic                                      o_wr_half,
    output logic             [jmd_pkg::QH_HALF_W-1:0] o_wr_data,
    output logic                                      o_done,
    output logic             [    jmd_pkg::CTX_W-1:0] o_done_ctx,
    output logic                                      o_done_bank,
    output logic             [                   9:0] o_done_cycles,
    input  logic             [  jmd_pkg::EPOCH_W-1:0] i_ctx_epoch    [jmd_pkg::NUM_CTX],
    output logic             [  jmd_pkg::NUM_CTX-1:0] o_ctx_busy
);

  import jmd_pkg::*;

  localparam int LANE_COLS = QR_CMUL / NT_MAX;
  localparam int ROWS = NR_MAX + NT_MAX;
  localparam int ROW_W = $clog2(ROWS);
  localparam int COL_W = $clog2(NT_MAX);
  localparam int GROUPS = NT_MAX / LANE_COLS;
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int OP_W = 3;
  localparam int LOAD_W = 4;
  localparam int BEAT_W = 6;
  localparam int ENTRY_W = NR_W + NT_W;
  localparam int WB_INDEX_W = $clog2(NUM_LEVELS + 3);
  localparam logic [QR_CYCLES_W-1:0] CYCLES_MAX = '1;

  // Job slot. Every job enters the slot first, so nothing in the engine
  // hangs off i_job_start or i_job.
  logic    slot_valid_r;
  qr_job_t slot_job_r;
  logic    engine_busy_r;
  // The engine has no use for the block sequence number
  /* verilator lint_off UNUSEDSIGNAL */
  qr_job_t job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    engine_start;
  qr_job_t start_job;
  logic    engine_finish;

  assign engine_start = !engine_busy_r && slot_valid_r;
  assign start_job    = slot_job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r  <= 1'b0;
      engine_busy_r <= 1'b0;
    end else begin
      if (i_job_start) begin
        slot_valid_r <= 1'b1;
      end else if (engine_start) begin
        slot_valid_r <= 1'b0;
      end
      if (engine_start) begin
        engine_busy_r <= 1'b1;
      end else if (engine_finish) begin
        engine_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_start) begin
      slot_job_r <= i_job;
    end
    if (engine_start) begin
      job_r <= start_job;
    end
  end

  assign o_qr_ready = !slot_valid_r;

  always_comb begin
    o_ctx_busy = '0;
    if (slot_valid_r) begin
      o_ctx_busy[slot_job_r.ctx] = 1'b1;
    end
    if (engine_busy_r) begin
      o_ctx_busy[job_r.ctx] = 1'b1;
    end
  end

  // Engine phases
  typedef enum logic [1:0] {
    ENGINE_IDLE,
    ENGINE_RUN,
    ENGINE_WRITE
  } engine_e;

  engine_e engine_r;
  logic    stale;
  logic    qr_done;
  logic    scalar_busy;
  logic    load_done_r;

  assign stale = i_ctx_epoch[job_r.ctx] != job_r.epoch;

  // Channel buffer reads, one beat a cycle
  logic               rd_valid_r;
  logic [ BEAT_W-1:0] rd_beat_r;
  logic [ BEAT_W-1:0] rd_last_r;
  logic [        1:0] ret_valid_r;
  logic [ BEAT_W-1:0] ret_beat_r    [2];
  logic [ENTRY_W-1:0] start_entries;
  logic               free_r;

  assign start_entries = ENTRY_W'(start_job.mode.nr) * ENTRY_W'(start_job.mode.nt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r  <= 1'b0;
      ret_valid_r <= '0;
      free_r      <= 1'b0;
      load_done_r <= 1'b0;
    end else begin
      ret_valid_r <= {ret_valid_r[0], rd_valid_r};
      free_r      <= 1'b0;
      if (engine_start) begin
        rd_valid_r  <= 1'b1;
        load_done_r <= 1'b0;
      end else if (rd_valid_r && rd_beat_r == rd_last_r) begin
        rd_valid_r <= 1'b0;
      end
      if (ret_valid_r[1] && ret_beat_r[1] == rd_last_r) begin
        free_r      <= 1'b1;
        load_done_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_beat_r     <= '0;
      rd_last_r     <= '0;
      ret_beat_r[0] <= '0;
      ret_beat_r[1] <= '0;
    end else begin
      if (engine_start) begin
        rd_beat_r <= '0;
        rd_last_r <= BEAT_W'((start_entries + ENTRY_W'(LOAD_W - 1)) >> 2);
      end else if (rd_valid_r) begin
        rd_beat_r <= rd_beat_r + 1'b1;
      end
      ret_beat_r[0] <= rd_beat_r;
      ret_beat_r[1] <= ret_beat_r[0];
    end
  end

  assign o_hbuf_rd       = rd_valid_r;
  assign o_hbuf_rd_ctx   = job_r.ctx;
  assign o_hbuf_rd_beat  = rd_beat_r;
  assign o_hbuf_free     = free_r;
  assign o_hbuf_free_ctx = job_r.ctx;

  // Unpacking: entry j Nr + i of the block is H[i][j]. A beat holds four
  // entries, so it ends at most one column and starts the next, whose rows
  // 0 to 2 go to the wrap slots.
  logic              beat_in;
  logic              nv_in;
  logic [  NR_W-1:0] load_row_r;
  logic [   COL_W:0] load_col_r;
  logic [  NR_W-1:0] nr;
  logic [   COL_W:0] nt;
  logic [LOAD_W-1:0] ld_valid_r;
  logic [ ROW_W-1:0] ld_row_r        [LOAD_W];
  logic [LOAD_W-1:0] ld_wrap_valid_r;
  logic [ COL_W-1:0] ld_col_r;
  logic [      31:0] ld_data_r       [LOAD_W];
  logic [      31:0] ld_wrap_data_r  [LOAD_W];
  logic              ld_complete_r;
  logic [   COL_W:0] cols_loaded_r;
  logic [  NV_W-1:0] nv_r;

  assign nr      = job_r.mode.nr;
  assign nt      = (COL_W + 1)'(job_r.mode.nt);
  assign beat_in = ret_valid_r[1] && ret_beat_r[1] != '0;
  assign nv_in   = ret_valid_r[1] && ret_beat_r[1] == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || engine_start) begin
      load_row_r <= '0;
      load_col_r <= '0;
    end else if (beat_in) begin
      if (load_row_r + NR_W'(LOAD_W) >= nr) begin
        load_row_r <= load_row_r + NR_W'(LOAD_W) - nr;
        load_col_r <= load_col_r + 1'b1;
      end else begin
        load_row_r <= load_row_r + NR_W'(LOAD_W);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (nv_in) begin
      nv_r <= i_hbuf_rd_data[NV_W-1:0];
    end
  end

  logic [     1:0] slot_entry     [LOAD_W];
  logic [NR_W-1:0] slot_row       [LOAD_W];
  logic [  NR_W:0] slot_wrap_entry[LOAD_W];

  always_comb begin
    for (int m = 0; m < LOAD_W; m++) begin
      slot_entry[m]      = 2'(m) - load_row_r[1:0];
      slot_row[m]        = load_row_r + NR_W'(slot_entry[m]);
      slot_wrap_entry[m] = (NR_W + 1)'(m) + (NR_W + 1)'(nr) - (NR_W + 1)'(load_row_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld_valid_r      <= '0;
      ld_wrap_valid_r <= '0;
      ld_complete_r   <= 1'b0;
    end else begin
      ld_complete_r <= beat_in && load_row_r + NR_W'(LOAD_W) >= nr;
      for (int m = 0; m < LOAD_W; m++) begin
        ld_valid_r[m] <= beat_in && slot_row[m] < nr && load_col_r < nt;
        ld_wrap_valid_r[m] <= beat_in && slot_wrap_entry[m] < (NR_W + 1)'(LOAD_W) &&
            load_col_r + 1'b1 < nt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ld_col_r <= load_col_r[COL_W-1:0];
    for (int m = 0; m < LOAD_W; m++) begin
      ld_row_r[m]       <= ROW_W'(slot_row[m]);
      ld_data_r[m]      <= i_hbuf_rd_data[32*slot_entry[m]+:32];
      ld_wrap_data_r[m] <= i_hbuf_rd_data[32*slot_wrap_entry[m][1:0]+:32];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || engine_start) begin
      cols_loaded_r <= '0;
    end else if (ld_complete_r) begin
      cols_loaded_r <= (COL_W + 1)'(ld_col_r) + 1'b1;
    end
  end

  // Reciprocal square root, shared by the noise variance and the pivots
  localparam logic RSQ_PIVOT = 1'b0;
  localparam logic RSQ_NOISE = 1'b1;

  logic                 rsq_in_valid;
  logic [QR_NORM_W-1:0] rsq_in_x;
  logic                 rsq_in_tag;
  logic                 rsq_valid;
  logic                 rsq_tag;
  logic [          5:0] rsq_sh;
  logic [    RSQ_W-1:0] rsq_f;
  logic [    RSQ_W-1:0] rsq_y1;
  logic                 pivot_rsq_valid;
  logic [QR_NORM_W-1:0] pivot_rsq_x;

  always_comb begin
    rsq_in_valid = pivot_rsq_valid;
    rsq_in_x     = pivot_rsq_x;
    rsq_in_tag   = RSQ_PIVOT;
    if (nv_in) begin
      rsq_in_valid = 1'b1;
      rsq_in_x     = QR_NORM_W'(i_hbuf_rd_data[NV_W-1:0]);
      rsq_in_tag   = RSQ_NOISE;
      if (i_hbuf_rd_data[NV_W-1:0] == '0) begin
        rsq_in_x = QR_NORM_W'(1);
      end
    end
  end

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
  logic [    AMP_W-1:0] amp;
  logic                 sigma_valid;
  logic [   QR_A_W-2:0] sigma;
  logic                 sigma_done_r;
  logic [SCALE_M_W-1:0] scale_m;
  logic [SCALE_S_W-1:0] scale_s;
  logic [      R_W-1:0] rd           [NT_MAX];
  logic [     R2_W-1:0] rd2          [NT_MAX];
  logic [    COL_W-1:0] step;
  logic                 deficient;

  always_comb begin
    case (job_r.mode.mod)
      MOD_QPSK:  amp = AMP_QPSK;
      MOD_QAM16: amp = AMP_QAM16;
      default:   amp = AMP_QAM64;
    endcase
  end

  jmd_sqrd_scalar u_scalar (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_amp           (amp),
      .i_llr_scale     (job_r.mode.llr_scale),
      .i_sh            (rsq_sh),
      .i_f             (rsq_f),
      .i_y1            (rsq_y1),
      .i_nv_valid      (rsq_valid && rsq_tag == RSQ_NOISE),
      .i_nv            (nv_r),
      .o_sigma_valid   (sigma_valid),
      .o_sigma         (sigma),
      .o_scale_m       (scale_m),
      .o_scale_s       (scale_s),
      .i_diag_valid    (rsq_valid && rsq_tag == RSQ_PIVOT),
      .i_diag_step     (step),
      .i_diag_deficient(deficient),
      .o_rd            (rd),
      .o_rd2           (rd2),
      .o_busy          (scalar_busy)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sigma_done_r <= 1'b0;
    end else if (engine_start) begin
      sigma_done_r <= 1'b0;
    end else if (sigma_valid) begin
      sigma_done_r <= 1'b1;
    end
  end

  // Sequencer and datapath
  logic                        iss_valid;
  logic        [     OP_W-1:0] iss_op;
  logic        [          1:0] iss_chunk;
  logic                        iss_first;
  logic                        iss_last;
  logic        [  GROUP_W-1:0] iss_group;
  logic        [    COL_W-1:0] iss_col        [LANE_COLS];
  logic        [LANE_COLS-1:0] iss_col_valid;
  logic        [    RSQ_W+2:0] iss_y1;
  logic        [          2:0] iss_shift;
  logic                        fb_q_valid;
  logic                        fb_q_last;
  logic                        fb_s_valid;
  logic                        fb_s_last;
  logic                        fb_u_valid;
  logic        [  GROUP_W-1:0] fb_u_group;
  logic        [          1:0] fb_u_chunk;
  logic                        fb_r_valid;
  logic        [  GROUP_W-1:0] fb_r_group;
  logic                        fb_n_valid;
  logic        [QR_NORM_W-1:0] fb_norm        [LANE_COLS];
  logic        [    COL_W-1:0] fb_n_col       [LANE_COLS];
  logic        [LANE_COLS-1:0] fb_n_col_valid;
  logic        [    COL_W-1:0] pos            [   NT_MAX];
  logic signed [      Q_W-1:0] qh_re          [   NT_MAX] [NR_MAX];
  logic signed [      Q_W-1:0] qh_im          [   NT_MAX] [NR_MAX];
  logic signed [   QR_R_W-1:0] r_re           [   NT_MAX] [NT_MAX];
  logic signed [   QR_R_W-1:0] r_im           [   NT_MAX] [NT_MAX];

  jmd_sqrd_ctrl u_ctrl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (engine_start),
      .i_nt            (start_job.mode.nt),
      .i_cols_loaded   (cols_loaded_r),
      .i_sigma_done    (sigma_done_r),
      .o_done          (qr_done),
      .o_pos           (pos),
      .o_rsq_valid     (pivot_rsq_valid),
      .o_rsq_x         (pivot_rsq_x),
      .i_rsq_valid     (rsq_valid && rsq_tag == RSQ_PIVOT),
      .i_rsq_sh_half   (rsq_sh[5:1]),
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
      .i_ld_valid      (ld_valid_r),
      .i_ld_row        (ld_row_r),
      .i_ld_wrap_valid (ld_wrap_valid_r),
      .i_ld_col        (ld_col_r),
      .i_ld_data       (ld_data_r),
      .i_ld_wrap_data  (ld_wrap_data_r),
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

  // Write-back
  logic [ WB_INDEX_W-1:0] wb_index_r;
  logic [ WB_INDEX_W-1:0] wb_index;
  logic [      LVL_W+1:0] wb_store;
  logic                   wb_half;
  logic [  QH_HALF_W-1:0] wb_data;
  logic                   wb_last;
  logic                   wr_valid_r;
  logic [      LVL_W+1:0] wr_store_r;
  logic                   wr_half_r;
  logic [  QH_HALF_W-1:0] wr_data_r;
  logic                   wr_last_r;
  logic                   wr_load;
  logic                   done_r;
  logic [QR_CYCLES_W-1:0] cycles_r;
  logic                   wb_begin;

  assign wb_begin = engine_r == ENGINE_RUN && qr_done && !scalar_busy && load_done_r;
  assign wb_index = wb_begin ? '0 : wb_index_r + 1'b1;
  assign wr_load  = (wb_begin && !stale) ||
      (engine_r == ENGINE_WRITE && o_wr_valid && i_wr_ready && !wr_last_r);

  jmd_sqrd_wb u_wb (
      .i_index  (wb_index),
      .i_nt     (job_r.mode.nt),
      .i_clamp  (job_r.mode.clamp),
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

  always_ff @(posedge i_clk) begin
    if (wr_load) begin
      wb_index_r <= wb_index;
      wr_store_r <= wb_store;
      wr_half_r  <= wb_half;
      wr_data_r  <= wb_data;
      wr_last_r  <= wb_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      engine_r   <= ENGINE_IDLE;
      wr_valid_r <= 1'b0;
      done_r     <= 1'b0;
      cycles_r   <= '0;
    end else begin
      done_r <= 1'b0;
      // The count includes the cycle the job spent entering the slot
      if (engine_start) begin
        cycles_r <= QR_CYCLES_W'(2);
      end else if (cycles_r != CYCLES_MAX) begin
        cycles_r <= cycles_r + 1'b1;
      end
      case (engine_r)
        ENGINE_IDLE: begin
          if (engine_start) begin
            engine_r <= ENGINE_RUN;
          end
        end
        ENGINE_RUN: begin
          if (wb_begin) begin
            engine_r   <= stale ? ENGINE_IDLE : ENGINE_WRITE;
            wr_valid_r <= !stale;
          end
        end
        default: begin
          if (stale) begin
            engine_r   <= ENGINE_IDLE;
            wr_valid_r <= 1'b0;
          end else if (o_wr_valid && i_wr_ready && wr_last_r) begin
            engine_r   <= ENGINE_IDLE;
            wr_valid_r <= 1'b0;
            done_r     <= 1'b1;
          end
        end
      endcase
    end
  end

  assign engine_finish = (engine_r == ENGINE_RUN && wb_begin && stale) ||
      (engine_r == ENGINE_WRITE && (stale || (o_wr_valid && i_wr_ready && wr_last_r)));

  // A held write is withdrawn as soon as the job turns stale, so no stale entry
  // lands after a context reset
  assign o_wr_valid = wr_valid_r && !stale;
  assign o_wr_store = wr_store_r;
  assign o_wr_ctx = job_r.ctx;
  assign o_wr_bank = job_r.bank;
  assign o_wr_half = wr_half_r;
  assign o_wr_data = wr_data_r;
  assign o_done = done_r && !stale;
  assign o_done_ctx = job_r.ctx;
  assign o_done_bank = job_r.bank;
  assign o_done_cycles = cycles_r;

`ifndef SYNTHESIS
  // Writes of the running job
  logic [WB_INDEX_W:0] writes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || engine_start) begin
      writes_r <= '0;
    end else if (o_wr_valid && i_wr_ready) begin
      writes_r <= writes_r + 1'b1;
    end
  end

  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid && !i_wr_ready |=> stale || (o_wr_valid && $stable(
      o_wr_store
  ) && $stable(
      o_wr_half
  ) && $stable(
      o_wr_data
  ) && $stable(
      o_wr_ctx
  ) && $stable(
      o_wr_bank
  )));

  a_start_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_start |-> o_qr_ready);

  a_done_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> writes_r == (WB_INDEX_W + 1)'(NUM_LEVELS + 3));

  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid |-> writes_r == (WB_INDEX_W + 1)'(wb_index_r));

  a_rsq_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(nv_in && pivot_rsq_valid));

  a_free_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hbuf_free |-> engine_busy_r);

  a_no_read_after_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_done_r && !engine_start |-> !o_hbuf_rd);
`endif

endmodule
