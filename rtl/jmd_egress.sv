// LLR egress: per-context buffers of 16-word pages between jmd_soft and the
// LLR stream.
//
// A reservation must come at most once every four cycles and never ask for
// more words than o_words_avail shows, and it takes every page its group
// will touch, so the words of an issued group always have room. Words leave
// on the stream as the context's credits allow, and a flush returns all of
// the context's pages and ends with one o_lab_valid.
module jmd_egress
  import jmd_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    input  soft_vec_t                    i_vec,
    output logic      [ EGR_AVAIL_W-1:0] o_words_avail [NUM_CTX],
    input  logic                         i_rsv,
    input  logic      [       CTX_W-1:0] i_rsv_ctx,
    input  logic      [   EGR_GRP_W-1:0] i_rsv_words,
    output logic                         o_llr_tvalid,
    input  logic                         i_llr_tready,
    output logic      [  LLR_DATA_W-1:0] o_llr_tdata,
    output logic      [LLR_PER_BEAT-1:0] o_llr_tkeep,
    output logic                         o_llr_tlast,
    output logic      [       CTX_W-1:0] o_llr_tid,
    input  logic                         i_lcr_valid,
    input  logic      [       CTX_W-1:0] i_lcr_ctx,
    input  logic      [    CREDIT_W-1:0] i_lcr_count,
    output logic                         o_lab_valid,
    output logic      [       CTX_W-1:0] o_lab_ctx,
    input  logic      [ EGR_LIMIT_W-1:0] i_egr_rsv     [NUM_CTX],
    input  logic      [ EGR_LIMIT_W-1:0] i_egr_ceil    [NUM_CTX],
    input  logic      [     EPOCH_W-1:0] i_ctx_epoch   [NUM_CTX],
    input  logic      [     NUM_CTX-1:0] i_ctx_flush,
    output logic      [     NUM_CTX-1:0] o_ctx_busy,
    output logic                         o_stat_vec,
    output logic      [       CTX_W-1:0] o_stat_vec_ctx,
    output logic                         o_stat_blk,
    output logic      [       CTX_W-1:0] o_stat_blk_ctx
);

  // Packed words
  logic                    wr_valid;
  logic [       CTX_W-1:0] wr_ctx;
  logic [  EGR_WORD_W-1:0] wr_data;
  logic [  EGR_META_W-1:0] wr_meta;
  logic                    write;

  // Pages
  logic                    pool_valid;
  logic [  EGR_PAGE_W-1:0] pool_page;
  logic [ EGR_PAGES_W-1:0] pool_free_count;
  logic                    alloc;
  logic [       CTX_W-1:0] alloc_ctx;
  logic                    page_free;
  logic [  EGR_PAGE_W-1:0] wr_page         [NUM_CTX];
  logic [  EGR_SLOT_W-1:0] wr_slot         [NUM_CTX];
  logic [  EGR_PAGE_W-1:0] rd_page         [NUM_CTX];
  logic [  EGR_SLOT_W-1:0] rd_slot         [NUM_CTX];

  // Picks and output
  logic [     NUM_CTX-1:0] ready;
  logic                    pick;
  logic [       CTX_W-1:0] pick_ctx;
  logic [     NUM_CTX-1:0] pick_done;
  logic [  EGR_META_W-1:0] pick_meta;
  logic                    pick_low;
  logic                    pick_high;
  logic [  EGR_PAGE_W-1:0] pick_page;
  logic [EGR_OFFSET_W-1:0] pick_slot;
  logic [  EGR_WORD_W-1:0] ram_rdata;
  logic                    room;
  logic [     NUM_CTX-1:0] credit_one;
  logic [     NUM_CTX-1:0] credit_two;
  logic [     NUM_CTX-1:0] out_idle;
  logic                    release_word;
  logic [       CTX_W-1:0] release_ctx;
  logic [  EGR_PAGE_W-1:0] release_page;
  logic [EGR_OFFSET_W-1:0] release_slot;

  // Flush
  logic [     NUM_CTX-1:0] flush_wait;
  logic                    finish;
  logic [       CTX_W-1:0] finish_ctx;

  jmd_egress_pack u_pack (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid),
      .i_vec         (i_vec),
      .i_ctx_epoch   (i_ctx_epoch),
      .i_ctx_flush   (i_ctx_flush),
      .o_wr_valid    (wr_valid),
      .o_wr_ctx      (wr_ctx),
      .o_wr_data     (wr_data),
      .o_wr_meta     (wr_meta),
      .i_wr_pop      (write),
      .o_stat_vec    (o_stat_vec),
      .o_stat_vec_ctx(o_stat_vec_ctx)
  );

  jmd_egress_rsv u_rsv (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rsv            (i_rsv),
      .i_rsv_ctx        (i_rsv_ctx),
      .i_rsv_words      (i_rsv_words),
      .i_egr_rsv        (i_egr_rsv),
      .i_egr_ceil       (i_egr_ceil),
      .i_ctx_flush      (i_ctx_flush),
      .o_words_avail    (o_words_avail),
      .o_alloc          (alloc),
      .o_alloc_ctx      (alloc_ctx),
      .i_pool_valid     (pool_valid),
      .i_pool_free_count(pool_free_count),
      .i_write          (write),
      .i_write_ctx      (wr_ctx),
      .i_pick_done      (pick_done),
      .i_release        (release_word),
      .i_release_ctx    (release_ctx),
      .i_page_free      (page_free),
      .i_idle           (out_idle),
      .o_ready          (ready),
      .o_flush_wait     (flush_wait),
      .o_finish         (finish),
      .o_finish_ctx     (finish_ctx),
      .o_lab_valid      (o_lab_valid),
      .o_lab_ctx        (o_lab_ctx),
      .o_ctx_busy       (o_ctx_busy)
  );

  jmd_page_pool #(
      .PAGES     (EGR_PAGES),
      .OWNERS    (NUM_CTX),
      .FREE_PORTS(1)
  ) u_pool (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_alloc_valid(pool_valid),
      .o_alloc_page (pool_page),
      .i_alloc      (alloc),
      .i_alloc_owner(alloc_ctx),
      .i_free       (page_free),
      .i_free_page  ('{release_page}),
      .i_flush      (finish),
      .i_flush_owner(finish_ctx),
      .o_free_count (pool_free_count)
  );

  jmd_egress_chain u_chain (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc       (alloc),
      .i_alloc_ctx   (alloc_ctx),
      .i_alloc_page  (pool_page),
      .i_write       (write),
      .i_write_ctx   (wr_ctx),
      .i_pick_done   (pick_done),
      .i_release     (release_word),
      .i_release_ctx (release_ctx),
      .i_release_page(release_page),
      .i_release_slot(release_slot),
      .o_page_free   (page_free),
      .i_finish      (finish),
      .i_finish_ctx  (finish_ctx),
      .o_wr_page     (wr_page),
      .o_wr_slot     (wr_slot),
      .o_rd_page     (rd_page),
      .o_rd_slot     (rd_slot)
  );

  jmd_egress_store u_store (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_valid  (wr_valid),
      .i_wr_ctx    (wr_ctx),
      .i_wr_data   (wr_data),
      .i_wr_meta   (wr_meta),
      .o_write     (write),
      .i_wr_page   (wr_page),
      .i_wr_slot   (wr_slot),
      .i_rd_page   (rd_page),
      .i_rd_slot   (rd_slot),
      .i_ready     (ready),
      .i_room      (room),
      .i_credit_one(credit_one),
      .i_credit_two(credit_two),
      .i_flush_wait(flush_wait),
      .i_ctx_flush (i_ctx_flush),
      .i_finish    (finish),
      .i_finish_ctx(finish_ctx),
      .o_pick      (pick),
      .o_pick_ctx  (pick_ctx),
      .o_pick_done (pick_done),
      .o_pick_meta (pick_meta),
      .o_pick_low  (pick_low),
      .o_pick_high (pick_high),
      .o_pick_page (pick_page),
      .o_pick_slot (pick_slot),
      .o_rdata     (ram_rdata)
  );

  jmd_egress_out u_out (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pick        (pick),
      .i_pick_ctx    (pick_ctx),
      .i_pick_meta   (pick_meta),
      .i_pick_low    (pick_low),
      .i_pick_high   (pick_high),
      .i_pick_page   (pick_page),
      .i_pick_slot   (pick_slot),
      .i_rdata       (ram_rdata),
      .o_room        (room),
      .o_credit_one  (credit_one),
      .o_credit_two  (credit_two),
      .o_idle        (out_idle),
      .o_release     (release_word),
      .o_release_ctx (release_ctx),
      .o_release_page(release_page),
      .o_release_slot(release_slot),
      .o_llr_tvalid  (o_llr_tvalid),
      .i_llr_tready  (i_llr_tready),
      .o_llr_tdata   (o_llr_tdata),
      .o_llr_tkeep   (o_llr_tkeep),
      .o_llr_tlast   (o_llr_tlast),
      .o_llr_tid     (o_llr_tid),
      .i_lcr_valid   (i_lcr_valid),
      .i_lcr_ctx     (i_lcr_ctx),
      .i_lcr_count   (i_lcr_count),
      .o_stat_blk    (o_stat_blk),
      .o_stat_blk_ctx(o_stat_blk_ctx)
  );

endmodule
