// Juvisy-MUD detector top level
//
// Samples are buffered per context by jmd_ingress, and jmd_sched issues one
// vector per four-cycle frame from a group whose samples, egress space and
// channel state are all ready, and for a flagged block its a priori LLRs in
// jmd_apri too. The vector is rotated, searched by a chain of NUM_LEVELS level
// stages and turned into LLRs for jmd_egress by jmd_soft, which meets the
// vector's a priori LLRs from jmd_apri there. Channel preprocessing (jmd_jobq,
// jmd_sqrd, jmd_chst) runs beside the pipeline.
module jmd_top
  import jmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sample stream
    input  logic                  i_smp_tvalid,
    output logic                  o_smp_tready,
    input  logic [SMP_DATA_W-1:0] i_smp_tdata,
    input  logic [     CTX_W-1:0] i_smp_tdest,
    input  logic [           1:0] i_smp_tuser,
    input  logic                  i_smp_tlast,

    // Sample credits
    output logic                o_scr_valid,
    output logic [   CTX_W-1:0] o_scr_ctx,
    output logic [CREDIT_W-1:0] o_scr_count,
    output logic                o_scr_clear,

    // AXI4 read master
    output logic               o_m_arvalid,
    input  logic               i_m_arready,
    output logic [ AXI_AW-1:0] o_m_araddr,
    output logic [AXI_IDW-1:0] o_m_arid,
    output logic [        7:0] o_m_arlen,
    output logic [        2:0] o_m_arsize,
    output logic [        1:0] o_m_arburst,
    input  logic               i_m_rvalid,
    output logic               o_m_rready,
    input  logic [ AXI_DW-1:0] i_m_rdata,
    input  logic [AXI_IDW-1:0] i_m_rid,
    input  logic [        1:0] i_m_rresp,
    input  logic               i_m_rlast,

    // LLR stream
    output logic                    o_llr_tvalid,
    input  logic                    i_llr_tready,
    output logic [  LLR_DATA_W-1:0] o_llr_tdata,
    output logic [LLR_PER_BEAT-1:0] o_llr_tkeep,
    output logic                    o_llr_tlast,
    output logic [       CTX_W-1:0] o_llr_tid,

    // LLR credits and abort
    input  logic                i_lcr_valid,
    input  logic [   CTX_W-1:0] i_lcr_ctx,
    input  logic [CREDIT_W-1:0] i_lcr_count,
    output logic                o_lab_valid,
    output logic [   CTX_W-1:0] o_lab_ctx,

    // A priori stream
    input  logic                    i_apr_tvalid,
    output logic                    o_apr_tready,
    input  logic [  LLR_DATA_W-1:0] i_apr_tdata,
    input  logic [LLR_PER_BEAT-1:0] i_apr_tkeep,
    input  logic [       CTX_W-1:0] i_apr_tdest,
    input  logic                    i_apr_tlast,

    // A priori credits
    output logic                o_acr_valid,
    output logic [   CTX_W-1:0] o_acr_ctx,
    output logic [CREDIT_W-1:0] o_acr_count,
    output logic                o_acr_clear,

    // AXI4-Lite slave
    input  logic               i_s_awvalid,
    output logic               o_s_awready,
    input  logic [AXIL_AW-1:0] i_s_awaddr,
    input  logic               i_s_wvalid,
    output logic               o_s_wready,
    input  logic [AXIL_DW-1:0] i_s_wdata,
    input  logic [        3:0] i_s_wstrb,
    output logic               o_s_bvalid,
    input  logic               i_s_bready,
    output logic [        1:0] o_s_bresp,
    input  logic               i_s_arvalid,
    output logic               o_s_arready,
    input  logic [AXIL_AW-1:0] i_s_araddr,
    output logic               o_s_rvalid,
    input  logic               i_s_rready,
    output logic [AXIL_DW-1:0] o_s_rdata,
    output logic [        1:0] o_s_rresp,

    output logic o_irq,
    output logic o_active
);

  // Context control
  ctx_state_e                            ctx_state         [     NUM_CTX];
  logic       [    EPOCH_W-1:0]          ctx_epoch         [     NUM_CTX];
  logic       [    EPOCH_W-1:0]          state_epoch       [     NUM_CTX];
  logic       [    NUM_CTX-1:0]          ctx_enable;
  logic       [    NUM_CTX-1:0]          ctx_flush;
  logic       [    NUM_CTX-1:0]          cmd_enable;
  logic       [    NUM_CTX-1:0]          cmd_drain;
  logic       [    NUM_CTX-1:0]          cmd_reset;
  logic       [            4:0]          fault_cause       [     NUM_CTX];
  logic       [    NUM_CTX-1:0]          evt_fault;
  logic       [    NUM_CTX-1:0]          evt_reset_done;
  logic       [    NUM_CTX-1:0]          evt_drain_done;
  logic       [           31:0]          stat              [     NUM_CTX] [7];
  logic       [    NUM_CTX-1:0]          stat_clr;

  // Configuration
  logic       [     AXI_AW-1:0]          ring_base         [     NUM_CTX];
  logic       [            3:0]          ring_size         [     NUM_CTX];
  logic       [           15:0]          ring_prod         [     NUM_CTX];
  logic       [           15:0]          ring_cons         [     NUM_CTX];
  logic       [            3:0]          axi_limit         [     NUM_CTX];
  logic                                  quiesce;
  logic                                  quiesced;
  mode_t                                 cfg_active        [     NUM_CTX];
  mode_t                                 cfg_pending       [     NUM_CTX];
  logic       [    NUM_CTX-1:0]          cfg_pending_valid;
  logic       [           15:0]          cfg_pending_idx   [     NUM_CTX];
  logic       [    NUM_CTX-1:0]          cfg_apply;
  logic       [            4:0]          weight            [     NUM_CTX];
  logic       [            7:0]          rate              [     NUM_CTX];
  logic       [            7:0]          ceil_share        [     NUM_CTX];
  logic       [            7:0]          smp_ceil          [     NUM_CTX];
  logic       [            7:0]          egr_rsv           [     NUM_CTX];
  logic       [            7:0]          egr_ceil          [     NUM_CTX];
  logic       [            7:0]          apr_ceil          [     NUM_CTX];
  logic       [            7:0]          apr_free_pages;

  // Busy and fault reports
  logic       [    NUM_CTX-1:0]          busy_jobq;
  logic       [    NUM_CTX-1:0]          busy_sqrd;
  logic       [    NUM_CTX-1:0]          busy_sched;
  logic       [    NUM_CTX-1:0]          busy_ingress;
  logic       [    NUM_CTX-1:0]          busy_egress;
  logic       [    NUM_CTX-1:0]          busy_apri;
  logic                                  jobq_fault;
  logic       [      CTX_W-1:0]          jobq_fault_ctx;
  logic       [            3:0]          jobq_fault_cause;
  logic                                  len_fault;
  logic       [      CTX_W-1:0]          len_fault_ctx;
  logic                                  apr_fault;
  logic       [      CTX_W-1:0]          apr_fault_ctx;
  logic                                  apr_end_fault;
  logic       [      CTX_W-1:0]          apr_end_fault_ctx;

  // Statistics pulses
  logic                                  stat_drop;
  logic                                  stat_proto;
  logic       [      CTX_W-1:0]          stat_ctx;
  logic                                  stat_vec;
  logic       [      CTX_W-1:0]          stat_vec_ctx;
  logic                                  stat_blk;
  logic       [      CTX_W-1:0]          stat_blk_ctx;
  logic                                  stat_apr_drop;
  logic       [      CTX_W-1:0]          stat_apr_ctx;

  // Groups and issue
  logic       [    NUM_CTX-1:0]          grp_valid;
  grp_desc_t                             grp_desc          [     NUM_CTX];
  logic                                  grp_take;
  logic       [      CTX_W-1:0]          grp_take_ctx;
  logic                                  issue_valid;
  vec_tag_t                              issue_tag;

  // A priori LLRs
  logic       [  APR_CNT_W-1:0]          apr_stored        [     NUM_CTX];
  logic       [    NUM_CTX-1:0]          apr_end_valid;
  logic       [ APR_LLRS_W-1:0]          apr_end_llrs      [     NUM_CTX];
  logic                                  apr_pop;
  logic       [      CTX_W-1:0]          apr_pop_ctx;
  logic                                  apr_soft_valid;
  logic       [  APR_REC_W-1:0]          apr_soft_llr;

  // Channel state control
  bank_info_t                            bank_info         [     NUM_CTX] [2];
  logic                                  bank_load;
  logic       [      CTX_W-1:0]          bank_load_ctx;
  logic                                  bank_load_bank;
  logic       [      SEQ_W-1:0]          bank_load_seq;
  logic       [  BLK_LEN_W-1:0]          bank_load_len;
  mode_t                                 bank_load_mode;
  logic                                  bank_drain;
  logic       [      CTX_W-1:0]          bank_drain_ctx;
  logic                                  bank_drain_bank;

  // Jobs and QR
  logic       [    NUM_CTX-1:0]          job_valid;
  qr_job_t                               job               [     NUM_CTX];
  logic       [  BLK_LEN_W-1:0]          job_len           [     NUM_CTX];
  logic                                  qr_ready;
  logic                                  qr_grant;
  logic       [      CTX_W-1:0]          qr_grant_ctx;
  logic                                  job_start;
  qr_job_t                               job_start_job;
  logic                                  qr_done;
  logic       [      CTX_W-1:0]          qr_done_ctx;
  logic                                  qr_done_bank;
  logic       [QR_CYCLES_W-1:0]          qr_done_cycles;
  logic                                  hbuf_rd;
  logic       [      CTX_W-1:0]          hbuf_rd_ctx;
  logic       [            5:0]          hbuf_rd_beat;
  logic       [     AXI_DW-1:0]          hbuf_rd_data;
  logic                                  hbuf_free;
  logic       [      CTX_W-1:0]          hbuf_free_ctx;
  logic                                  st_wr_valid;
  logic                                  st_wr_ready;
  logic       [    STORE_W-1:0]          st_wr_store;
  logic       [      CTX_W-1:0]          st_wr_ctx;
  logic                                  st_wr_bank;
  logic                                  st_wr_half;
  logic       [  QH_HALF_W-1:0]          st_wr_data;

  // Egress space
  logic       [EGR_AVAIL_W-1:0]          egr_words_avail   [     NUM_CTX];
  logic                                  egr_rsv_valid;
  logic       [      CTX_W-1:0]          egr_rsv_ctx;
  logic       [  EGR_GRP_W-1:0]          egr_rsv_words;

  // Datapath frames
  logic                                  vec_valid;
  vec_tag_t                              vec_tag;
  logic       [ SMP_WORD_W-1:0]          vec_data;

  logic                                  qh_rd;
  logic       [      CTX_W-1:0]          qh_rd_ctx;
  logic                                  qh_rd_bank;
  logic                                  qh_rd_half;
  logic                                  qh_rd_last;
  logic       [  QH_HALF_W-1:0]          qh_rd_data;

  logic       [ NUM_LEVELS-1:0]          row_rd;
  logic       [      CTX_W-1:0]          row_rd_ctx        [  NUM_LEVELS];
  logic       [ NUM_LEVELS-1:0]          row_rd_bank;
  logic       [ NUM_LEVELS-1:0]          row_rd_last;
  r_row_t                                row_rd_data       [  NUM_LEVELS];

  logic                                  soft_rd;
  logic       [      CTX_W-1:0]          soft_rd_ctx;
  logic                                  soft_rd_bank;
  logic                                  soft_rd_last;
  soft_par_t                             soft_rd_data;

  // Level chain links: index s is the input of stage s, NUM_LEVELS the chain output
  logic       [   NUM_LEVELS:0]          chain_valid;
  vec_tag_t                              chain_tag         [NUM_LEVELS+1];
  logic       [ NUM_LEVELS-1:0][Z_W-1:0] chain_z           [NUM_LEVELS+1];
  surv_t      [K_PER_CYCLE-1:0]          chain_surv        [NUM_LEVELS+1];

  logic                                  soft_valid;
  soft_vec_t                             soft_vec;

  // Peers see o_active low for at least one cycle at every reset
  logic                                  active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  assign o_active = active_r && i_rst_n;

  // Registers
  jmd_csr u_csr (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_s_awvalid        (i_s_awvalid),
      .o_s_awready        (o_s_awready),
      .i_s_awaddr         (i_s_awaddr),
      .i_s_wvalid         (i_s_wvalid),
      .o_s_wready         (o_s_wready),
      .i_s_wdata          (i_s_wdata),
      .i_s_wstrb          (i_s_wstrb),
      .o_s_bvalid         (o_s_bvalid),
      .i_s_bready         (i_s_bready),
      .o_s_bresp          (o_s_bresp),
      .i_s_arvalid        (i_s_arvalid),
      .o_s_arready        (o_s_arready),
      .i_s_araddr         (i_s_araddr),
      .o_s_rvalid         (o_s_rvalid),
      .i_s_rready         (i_s_rready),
      .o_s_rdata          (o_s_rdata),
      .o_s_rresp          (o_s_rresp),
      .o_irq              (o_irq),
      .o_ring_base        (ring_base),
      .o_ring_size        (ring_size),
      .o_ring_prod        (ring_prod),
      .i_ring_cons        (ring_cons),
      .o_axi_limit        (axi_limit),
      .o_quiesce          (quiesce),
      .i_quiesced         (quiesced),
      .o_cfg_active       (cfg_active),
      .o_cfg_pending      (cfg_pending),
      .o_cfg_pending_valid(cfg_pending_valid),
      .o_cfg_pending_idx  (cfg_pending_idx),
      .i_cfg_apply        (cfg_apply),
      .o_weight           (weight),
      .o_rate             (rate),
      .o_ceil             (ceil_share),
      .o_smp_ceil         (smp_ceil),
      .o_egr_rsv          (egr_rsv),
      .o_egr_ceil         (egr_ceil),
      .o_apr_ceil         (apr_ceil),
      .i_apr_free_pages   (apr_free_pages),
      .o_cmd_enable       (cmd_enable),
      .o_cmd_drain        (cmd_drain),
      .o_cmd_reset        (cmd_reset),
      .i_ctx_state        (ctx_state),
      .i_ctx_epoch        (state_epoch),
      .i_ctx_flush        (ctx_flush),
      .i_fault_cause      (fault_cause),
      .i_evt_fault        (evt_fault),
      .i_evt_reset_done   (evt_reset_done),
      .i_evt_drain_done   (evt_drain_done),
      .i_stat             (stat),
      .o_stat_clr         (stat_clr)
  );

  // Contexts
  jmd_ctx u_ctx (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cmd_enable       (cmd_enable),
      .i_cmd_drain        (cmd_drain),
      .i_cmd_reset        (cmd_reset),
      .i_fault            (jobq_fault),
      .i_fault_ctx        (jobq_fault_ctx),
      .i_fault_cause      (jobq_fault_cause),
      .i_len_fault        (len_fault),
      .i_len_fault_ctx    (len_fault_ctx),
      .i_apr_fault        (apr_fault),
      .i_apr_fault_ctx    (apr_fault_ctx),
      .i_apr_end_fault    (apr_end_fault),
      .i_apr_end_fault_ctx(apr_end_fault_ctx),
      .i_busy_jobq        (busy_jobq),
      .i_busy_sqrd        (busy_sqrd),
      .i_busy_sched       (busy_sched),
      .i_busy_ingress     (busy_ingress),
      .i_busy_egress      (busy_egress),
      .i_busy_apri        (busy_apri),
      .i_bank_info        (bank_info),
      .i_issue            (issue_valid),
      .i_issue_ctx        (issue_tag.ctx),
      .i_retire           (soft_valid),
      .i_retire_ctx       (soft_vec.tag.ctx),
      .o_ctx_state        (ctx_state),
      .o_ctx_epoch        (ctx_epoch),
      .o_state_epoch      (state_epoch),
      .o_ctx_enable       (ctx_enable),
      .o_ctx_flush        (ctx_flush),
      .o_fault_cause      (fault_cause),
      .o_evt_fault        (evt_fault),
      .o_evt_reset_done   (evt_reset_done),
      .o_evt_drain_done   (evt_drain_done),
      .i_stat_drop        (stat_drop),
      .i_stat_proto       (stat_proto),
      .i_stat_ctx         (stat_ctx),
      .i_stat_vec         (stat_vec),
      .i_stat_vec_ctx     (stat_vec_ctx),
      .i_stat_blk         (stat_blk),
      .i_stat_blk_ctx     (stat_blk_ctx),
      .i_stat_qr          (qr_done),
      .i_stat_qr_ctx      (qr_done_ctx),
      .i_stat_apr_drop    (stat_apr_drop),
      .i_stat_apr_ctx     (stat_apr_ctx),
      .i_stat_clr         (stat_clr),
      .o_stat             (stat)
  );

  // Descriptor rings and channel fetch
  jmd_jobq u_jobq (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_m_arvalid        (o_m_arvalid),
      .i_m_arready        (i_m_arready),
      .o_m_araddr         (o_m_araddr),
      .o_m_arid           (o_m_arid),
      .o_m_arlen          (o_m_arlen),
      .o_m_arsize         (o_m_arsize),
      .o_m_arburst        (o_m_arburst),
      .i_m_rvalid         (i_m_rvalid),
      .o_m_rready         (o_m_rready),
      .i_m_rdata          (i_m_rdata),
      .i_m_rid            (i_m_rid),
      .i_m_rresp          (i_m_rresp),
      .i_m_rlast          (i_m_rlast),
      .i_ring_base        (ring_base),
      .i_ring_size        (ring_size),
      .i_ring_prod        (ring_prod),
      .o_ring_cons        (ring_cons),
      .i_axi_limit        (axi_limit),
      .i_quiesce          (quiesce),
      .o_quiesced         (quiesced),
      .i_cfg_active       (cfg_active),
      .i_cfg_pending      (cfg_pending),
      .i_cfg_pending_valid(cfg_pending_valid),
      .i_cfg_pending_idx  (cfg_pending_idx),
      .o_cfg_apply        (cfg_apply),
      .o_job_valid        (job_valid),
      .o_job              (job),
      .o_job_len          (job_len),
      .i_qr_grant         (qr_grant),
      .i_qr_grant_ctx     (qr_grant_ctx),
      .o_job_start        (job_start),
      .o_job_start_job    (job_start_job),
      .i_hbuf_rd          (hbuf_rd),
      .i_hbuf_rd_ctx      (hbuf_rd_ctx),
      .i_hbuf_rd_beat     (hbuf_rd_beat),
      .o_hbuf_rd_data     (hbuf_rd_data),
      .i_hbuf_free        (hbuf_free),
      .i_hbuf_free_ctx    (hbuf_free_ctx),
      .i_ctx_state        (ctx_state),
      .i_ctx_epoch        (ctx_epoch),
      .i_ctx_flush        (ctx_flush),
      .o_ctx_busy         (busy_jobq),
      .o_fault            (jobq_fault),
      .o_fault_ctx        (jobq_fault_ctx),
      .o_fault_cause      (jobq_fault_cause)
  );

  // Sorted QR
  jmd_sqrd u_sqrd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job_start    (job_start),
      .i_job          (job_start_job),
      .o_qr_ready     (qr_ready),
      .o_hbuf_rd      (hbuf_rd),
      .o_hbuf_rd_ctx  (hbuf_rd_ctx),
      .o_hbuf_rd_beat (hbuf_rd_beat),
      .i_hbuf_rd_data (hbuf_rd_data),
      .o_hbuf_free    (hbuf_free),
      .o_hbuf_free_ctx(hbuf_free_ctx),
      .o_wr_valid     (st_wr_valid),
      .i_wr_ready     (st_wr_ready),
      .o_wr_store     (st_wr_store),
      .o_wr_ctx       (st_wr_ctx),
      .o_wr_bank      (st_wr_bank),
      .o_wr_half      (st_wr_half),
      .o_wr_data      (st_wr_data),
      .o_done         (qr_done),
      .o_done_ctx     (qr_done_ctx),
      .o_done_bank    (qr_done_bank),
      .o_done_cycles  (qr_done_cycles),
      .i_ctx_epoch    (ctx_epoch),
      .o_ctx_busy     (busy_sqrd)
  );

  // Channel state
  jmd_chst u_chst (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_valid    (st_wr_valid),
      .o_wr_ready    (st_wr_ready),
      .i_wr_store    (st_wr_store),
      .i_wr_ctx      (st_wr_ctx),
      .i_wr_bank     (st_wr_bank),
      .i_wr_half     (st_wr_half),
      .i_wr_data     (st_wr_data),
      .i_done        (qr_done),
      .i_done_ctx    (qr_done_ctx),
      .i_done_bank   (qr_done_bank),
      .i_load        (bank_load),
      .i_load_ctx    (bank_load_ctx),
      .i_load_bank   (bank_load_bank),
      .i_load_seq    (bank_load_seq),
      .i_load_len    (bank_load_len),
      .i_load_mode   (bank_load_mode),
      .i_drain       (bank_drain),
      .i_drain_ctx   (bank_drain_ctx),
      .i_drain_bank  (bank_drain_bank),
      .i_ctx_flush   (ctx_flush),
      .o_bank_info   (bank_info),
      .i_qh_rd       (qh_rd),
      .i_qh_rd_ctx   (qh_rd_ctx),
      .i_qh_rd_bank  (qh_rd_bank),
      .i_qh_rd_half  (qh_rd_half),
      .i_qh_rd_last  (qh_rd_last),
      .o_qh_rd_data  (qh_rd_data),
      .i_row_rd      (row_rd),
      .i_row_rd_ctx  (row_rd_ctx),
      .i_row_rd_bank (row_rd_bank),
      .i_row_rd_last (row_rd_last),
      .o_row_rd_data (row_rd_data),
      .i_soft_rd     (soft_rd),
      .i_soft_rd_ctx (soft_rd_ctx),
      .i_soft_rd_bank(soft_rd_bank),
      .i_soft_rd_last(soft_rd_last),
      .o_soft_rd_data(soft_rd_data)
  );

  // Scheduler
  jmd_sched u_sched (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_grp_valid      (grp_valid),
      .i_grp_desc       (grp_desc),
      .o_grp_take       (grp_take),
      .o_grp_take_ctx   (grp_take_ctx),
      .o_rd_valid       (issue_valid),
      .o_rd_tag         (issue_tag),
      .i_bank_info      (bank_info),
      .o_bank_load      (bank_load),
      .o_bank_load_ctx  (bank_load_ctx),
      .o_bank_load_bank (bank_load_bank),
      .o_bank_load_seq  (bank_load_seq),
      .o_bank_load_len  (bank_load_len),
      .o_bank_load_mode (bank_load_mode),
      .o_bank_drain     (bank_drain),
      .o_bank_drain_ctx (bank_drain_ctx),
      .o_bank_drain_bank(bank_drain_bank),
      .i_job_valid      (job_valid),
      .i_job            (job),
      .i_job_len        (job_len),
      .i_qr_ready       (qr_ready),
      .o_qr_grant       (qr_grant),
      .o_qr_grant_ctx   (qr_grant_ctx),
      .i_qr_done        (qr_done),
      .i_qr_done_ctx    (qr_done_ctx),
      .i_qr_done_cycles (qr_done_cycles),
      .i_egr_words_avail(egr_words_avail),
      .o_egr_rsv        (egr_rsv_valid),
      .o_egr_rsv_ctx    (egr_rsv_ctx),
      .o_egr_rsv_words  (egr_rsv_words),
      .i_ctx_state      (ctx_state),
      .i_ctx_epoch      (ctx_epoch),
      .i_ctx_flush      (ctx_flush),
      .i_weight         (weight),
      .i_rate           (rate),
      .i_ceil           (ceil_share),
      .o_len_fault      (len_fault),
      .o_len_fault_ctx  (len_fault_ctx),
      .o_ctx_busy       (busy_sched),
      .i_apr_stored     (apr_stored),
      .i_apr_end_valid  (apr_end_valid),
      .i_apr_end_llrs   (apr_end_llrs),
      .o_apr_pop        (apr_pop),
      .o_apr_pop_ctx    (apr_pop_ctx),
      .o_apr_fault      (apr_fault),
      .o_apr_fault_ctx  (apr_fault_ctx)
  );

  // Sample ingress
  jmd_ingress u_ingress (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_smp_tvalid  (i_smp_tvalid),
      .o_smp_tready  (o_smp_tready),
      .i_smp_tdata   (i_smp_tdata),
      .i_smp_tdest   (i_smp_tdest),
      .i_smp_tuser   (i_smp_tuser),
      .i_smp_tlast   (i_smp_tlast),
      .o_scr_valid   (o_scr_valid),
      .o_scr_ctx     (o_scr_ctx),
      .o_scr_count   (o_scr_count),
      .o_scr_clear   (o_scr_clear),
      .o_grp_valid   (grp_valid),
      .o_grp_desc    (grp_desc),
      .i_grp_take    (grp_take),
      .i_grp_take_ctx(grp_take_ctx),
      .i_rd_valid    (issue_valid),
      .i_rd_tag      (issue_tag),
      .o_vec_valid   (vec_valid),
      .o_vec_tag     (vec_tag),
      .o_vec_data    (vec_data),
      .i_ctx_state   (ctx_state),
      .i_ctx_enable  (ctx_enable),
      .i_ctx_flush   (ctx_flush),
      .o_ctx_busy    (busy_ingress),
      .i_smp_ceil    (smp_ceil),
      .o_stat_drop   (stat_drop),
      .o_stat_proto  (stat_proto),
      .o_stat_ctx    (stat_ctx)
  );

  // A priori LLRs
  jmd_apri u_apri (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_apr_tvalid(i_apr_tvalid),
      .o_apr_tready(o_apr_tready),
      .i_apr_tdata (i_apr_tdata),
      .i_apr_tkeep (i_apr_tkeep),
      .i_apr_tdest (i_apr_tdest),
      .i_apr_tlast (i_apr_tlast),
      .o_acr_valid (o_acr_valid),
      .o_acr_ctx   (o_acr_ctx),
      .o_acr_count (o_acr_count),
      .o_acr_clear (o_acr_clear),
      .o_stored    (apr_stored),
      .o_end_valid (apr_end_valid),
      .o_end_llrs  (apr_end_llrs),
      .i_pop       (apr_pop),
      .i_pop_ctx   (apr_pop_ctx),
      .i_rd_valid  (issue_valid),
      .i_rd_tag    (issue_tag),
      .o_soft_valid(apr_soft_valid),
      .o_soft_llr  (apr_soft_llr),
      .i_ctx_state (ctx_state),
      .i_ctx_enable(ctx_enable),
      .i_ctx_flush (ctx_flush),
      .o_ctx_busy  (busy_apri),
      .i_apr_ceil  (apr_ceil),
      .o_free_pages(apr_free_pages),
      .o_fault     (apr_end_fault),
      .o_fault_ctx (apr_end_fault_ctx),
      .o_stat_drop (stat_apr_drop),
      .o_stat_ctx  (stat_apr_ctx)
  );

  // Rotation
  jmd_rot u_rot (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (vec_valid),
      .i_tag       (vec_tag),
      .i_data      (vec_data),
      .o_qh_rd     (qh_rd),
      .o_qh_rd_ctx (qh_rd_ctx),
      .o_qh_rd_bank(qh_rd_bank),
      .o_qh_rd_half(qh_rd_half),
      .o_qh_rd_last(qh_rd_last),
      .i_qh_rd_data(qh_rd_data),
      .o_valid     (chain_valid[0]),
      .o_tag       (chain_tag[0]),
      .o_z         (chain_z[0]),
      .o_surv      (chain_surv[0])
  );

  // Level chain
  for (genvar stage = 0; stage < NUM_LEVELS; stage++) begin : g_level
    jmd_level #(
        .STAGE(stage)
    ) u_level (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_valid      (chain_valid[stage]),
        .i_tag        (chain_tag[stage]),
        .i_z          (chain_z[stage]),
        .i_surv       (chain_surv[stage]),
        .o_row_rd     (row_rd[stage]),
        .o_row_rd_ctx (row_rd_ctx[stage]),
        .o_row_rd_bank(row_rd_bank[stage]),
        .o_row_rd_last(row_rd_last[stage]),
        .i_row_rd_data(row_rd_data[stage]),
        .o_valid      (chain_valid[stage+1]),
        .o_tag        (chain_tag[stage+1]),
        .o_z          (chain_z[stage+1]),
        .o_surv       (chain_surv[stage+1])
    );
  end

  // Soft output
  jmd_soft u_soft (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (chain_valid[NUM_LEVELS]),
      .i_tag         (chain_tag[NUM_LEVELS]),
      .i_surv        (chain_surv[NUM_LEVELS]),
      .i_apr_valid   (apr_soft_valid),
      .i_apr_llr     (apr_soft_llr),
      .o_soft_rd     (soft_rd),
      .o_soft_rd_ctx (soft_rd_ctx),
      .o_soft_rd_bank(soft_rd_bank),
      .o_soft_rd_last(soft_rd_last),
      .i_soft_rd_data(soft_rd_data),
      .o_valid       (soft_valid),
      .o_vec         (soft_vec)
  );

  // LLR egress
  jmd_egress u_egress (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (soft_valid),
      .i_vec         (soft_vec),
      .o_words_avail (egr_words_avail),
      .i_rsv         (egr_rsv_valid),
      .i_rsv_ctx     (egr_rsv_ctx),
      .i_rsv_words   (egr_rsv_words),
      .o_llr_tvalid  (o_llr_tvalid),
      .i_llr_tready  (i_llr_tready),
      .o_llr_tdata   (o_llr_tdata),
      .o_llr_tkeep   (o_llr_tkeep),
      .o_llr_tlast   (o_llr_tlast),
      .o_llr_tid     (o_llr_tid),
      .i_lcr_valid   (i_lcr_valid),
      .i_lcr_ctx     (i_lcr_ctx),
      .i_lcr_count   (i_lcr_count),
      .o_lab_valid   (o_lab_valid),
      .o_lab_ctx     (o_lab_ctx),
      .i_egr_rsv     (egr_rsv),
      .i_egr_ceil    (egr_ceil),
      .i_ctx_epoch   (ctx_epoch),
      .i_ctx_flush   (ctx_flush),
      .o_ctx_busy    (busy_egress),
      .o_stat_vec    (stat_vec),
      .o_stat_vec_ctx(stat_vec_ctx),
      .o_stat_blk    (stat_blk),
      .o_stat_blk_ctx(stat_blk_ctx)
  );

`ifndef SYNTHESIS
  // Top-level invariants
  a_active_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_active);
  a_tready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_smp_tready);
  a_arvalid_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_m_arvalid);
  a_llr_tvalid_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_llr_tvalid);
  a_axil_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !(o_s_awready || o_s_wready || o_s_arready));
  a_apr_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_apr_tready && !o_acr_valid);
  a_chain_frame_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chain_valid[0] |=> !chain_valid[0] [* 3]);

  // Each issue and its context, APR_SOFT_DELAY cycles on, must be the vector
  // that reaches jmd_soft, and the a priori record must come with it
  logic [APR_SOFT_DELAY:1] issue_delay_r;
  logic [CTX_W-1:0] issue_ctx_delay_r[APR_SOFT_DELAY:1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_delay_r <= '0;
    end else begin
      issue_delay_r <= {issue_delay_r[APR_SOFT_DELAY-1:1], issue_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    issue_ctx_delay_r[1] <= issue_tag.ctx;
    for (int k = 2; k <= APR_SOFT_DELAY; k++) begin
      issue_ctx_delay_r[k] <= issue_ctx_delay_r[k-1];
    end
  end

  a_soft_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_delay_r[APR_SOFT_DELAY] == chain_valid[NUM_LEVELS]
      && (!chain_valid[NUM_LEVELS]
      || issue_ctx_delay_r[APR_SOFT_DELAY] == chain_tag[NUM_LEVELS].ctx));

  a_apri_record_meets_vector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apr_soft_valid == chain_valid[NUM_LEVELS]);
`endif

endmodule
