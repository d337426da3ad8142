// A priori LLR input: stream slave, paged buffer, read-out at issue and delay.
//
// Each context's a priori beats form one stream over a chain of pages in the
// one-port a priori RAM, which we write on even cycles and read on odd cycles.
// A pairing register per context holds the first beat of each word, so only
// whole words are written. When jmd_sched issues a vector of a flagged block,
// its bytes are cut from the stream into a record that waits in a delay RAM
// until the vector reaches jmd_soft.
module jmd_apri
  import jmd_pkg::*;
#(
    parameter int SOFT_DELAY = APR_SOFT_DELAY
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // a priori stream and its credits
    input  logic                                     i_apr_tvalid,
    output logic                                     o_apr_tready,
    input  logic       [  LLR_DATA_W-1:0]            i_apr_tdata,
    input  logic       [LLR_PER_BEAT-1:0]            i_apr_tkeep,
    input  logic       [       CTX_W-1:0]            i_apr_tdest,
    input  logic                                     i_apr_tlast,
    output logic                                     o_acr_valid,
    output logic       [       CTX_W-1:0]            o_acr_ctx,
    output logic       [    CREDIT_W-1:0]            o_acr_count,
    output logic                                     o_acr_clear,
    // scheduler
    output logic       [   APR_CNT_W-1:0]            o_stored    [NUM_CTX],
    output logic       [     NUM_CTX-1:0]            o_end_valid,
    output logic       [  APR_LLRS_W-1:0]            o_end_llrs  [NUM_CTX],
    input  logic                                     i_pop,
    input  logic       [       CTX_W-1:0]            i_pop_ctx,
    input  logic                                     i_rd_valid,
    input  vec_tag_t                                 i_rd_tag,
    // soft output
    output logic                                     o_soft_valid,
    output logic       [ LLR_PER_VEC-1:0][LLR_W-1:0] o_soft_llr,
    // contexts, registers and statistics
    input  ctx_state_e                               i_ctx_state [NUM_CTX],
    input  logic       [     NUM_CTX-1:0]            i_ctx_enable,
    input  logic       [     NUM_CTX-1:0]            i_ctx_flush,
    output logic       [     NUM_CTX-1:0]            o_ctx_busy,
    input  logic       [             7:0]            i_apr_ceil  [NUM_CTX],
    output logic       [             7:0]            o_free_pages,
    output logic                                     o_fault,
    output logic       [       CTX_W-1:0]            o_fault_ctx,
    output logic                                     o_stat_drop,
    output logic       [       CTX_W-1:0]            o_stat_ctx
);

  localparam int WORD_BITS = 2 * LLR_DATA_W;
  localparam int BEAT_W = $clog2(2 * APR_PAGE_WORDS);
  localparam int OFFSET_W = $clog2(APR_PAGE_WORDS * WORD_BITS / 8);
  localparam int WORD_W = $clog2(APR_PAGE_WORDS);
  localparam int BYTES_W = $clog2(LLR_PER_VEC + 1);
  localparam int ADDR_W = $clog2(APR_WORDS);
  localparam int SLOT_W = $clog2(APR_SLOTS);

  // Even cycles write and odd cycles read
  logic                           odd_r;

  // Receiver and credits
  logic [            NUM_CTX-1:0] credit_avail;
  logic                           consume;
  logic [              CTX_W-1:0] consume_ctx;
  logic                           beat;
  logic [              CTX_W-1:0] beat_ctx;
  logic [         LLR_DATA_W-1:0] beat_data;
  logic [            NUM_CTX-1:0] credit_busy;

  // Chains
  logic [         APR_PAGE_W-1:0] beat_page;
  logic [             BEAT_W-1:0] beat_index;
  logic                           plan;
  logic [              CTX_W-1:0] plan_ctx;
  logic [            BYTES_W-1:0] plan_bytes;
  logic                           plan_round;
  logic [         APR_PAGE_W-1:0] plan_page;
  logic [           OFFSET_W-1:0] plan_offset;
  logic [         APR_PAGE_W-1:0] plan_link;
  logic                           page_free;
  logic [              CTX_W-1:0] page_free_ctx;
  logic [         APR_PAGE_W-1:0] page_free_page;
  logic [$clog2(APR_PAGES+1)-1:0] pool_free_count;
  logic [            NUM_CTX-1:0] chain_busy;

  // Words and the RAM
  logic [              CTX_W-1:0] look_ctx;
  logic [             ADDR_W-1:0] look_addr;
  logic                           look_held;
  logic                           look_hit;
  logic [          WORD_BITS-1:0] look_data;
  logic                           ram_we;
  logic [             ADDR_W-1:0] ram_waddr;
  logic [          WORD_BITS-1:0] ram_wdata;
  logic                           ram_re;
  logic [             ADDR_W-1:0] ram_raddr;
  logic [          WORD_BITS-1:0] ram_rdata;

  // Records
  logic [             SLOT_W-1:0] issue_slot;
  logic                           rec_valid;
  logic [             SLOT_W-1:0] rec_slot;
  logic [          APR_REC_W-1:0] rec_llr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      odd_r <= 1'b0;
    end else begin
      odd_r <= !odd_r;
    end
  end

  assign o_apr_tready = i_rst_n;

  jmd_apri_rx u_rx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_apr_tvalid  (i_apr_tvalid),
      .i_apr_tdata   (i_apr_tdata),
      .i_apr_tkeep   (i_apr_tkeep),
      .i_apr_tdest   (i_apr_tdest),
      .i_apr_tlast   (i_apr_tlast),
      .i_ctx_state   (i_ctx_state),
      .i_ctx_flush   (i_ctx_flush),
      .i_credit_avail(credit_avail),
      .o_consume     (consume),
      .o_consume_ctx (consume_ctx),
      .o_beat        (beat),
      .o_beat_ctx    (beat_ctx),
      .o_beat_data   (beat_data),
      .o_stored      (o_stored),
      .o_end_valid   (o_end_valid),
      .o_end_llrs    (o_end_llrs),
      .i_pop         (i_pop),
      .i_pop_ctx     (i_pop_ctx),
      .o_stat_drop   (o_stat_drop),
      .o_stat_ctx    (o_stat_ctx),
      .o_fault       (o_fault),
      .o_fault_ctx   (o_fault_ctx)
  );

  jmd_apri_credit u_credit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ctx_state    (i_ctx_state),
      .i_ctx_enable   (i_ctx_enable),
      .i_ctx_flush    (i_ctx_flush),
      .i_apr_ceil     (i_apr_ceil),
      .i_consume      (consume),
      .i_consume_ctx  (consume_ctx),
      .i_page_free    (page_free),
      .i_page_free_ctx(page_free_ctx),
      .o_credit_avail (credit_avail),
      .o_acr_valid    (o_acr_valid),
      .o_acr_ctx      (o_acr_ctx),
      .o_acr_count    (o_acr_count),
      .o_acr_clear    (o_acr_clear),
      .o_busy         (credit_busy),
      .o_free_pages   (o_free_pages)
  );

  jmd_apri_chain u_chain (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_store         (beat),
      .i_store_ctx     (beat_ctx),
      .o_store_page    (beat_page),
      .o_store_beat    (beat_index),
      .i_read          (plan),
      .i_read_ctx      (plan_ctx),
      .i_read_bytes    (plan_bytes),
      .i_read_round    (plan_round),
      .o_read_page     (plan_page),
      .o_read_offset   (plan_offset),
      .o_read_link     (plan_link),
      .i_look_ctx      (look_ctx),
      .i_look_page     (look_addr[ADDR_W-1:WORD_W]),
      .i_look_word     (look_addr[WORD_W-1:0]),
      .o_look_held     (look_held),
      .o_page_free     (page_free),
      .o_page_free_ctx (page_free_ctx),
      .o_page_free_page(page_free_page),
      .o_free_count    (pool_free_count),
      .i_ctx_flush     (i_ctx_flush),
      .o_busy          (chain_busy)
  );

  jmd_apri_write u_write (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_odd           (odd_r),
      .i_beat          (beat),
      .i_beat_ctx      (beat_ctx),
      .i_beat_data     (beat_data),
      .i_beat_page     (beat_page),
      .i_beat_index    (beat_index),
      .i_page_free     (page_free),
      .i_page_free_page(page_free_page),
      .i_ctx_flush     (i_ctx_flush),
      .o_we            (ram_we),
      .o_waddr         (ram_waddr),
      .o_wdata         (ram_wdata),
      .i_look_ctx      (look_ctx),
      .i_look_addr     (look_addr),
      .i_look_held     (look_held),
      .o_look_hit      (look_hit),
      .o_look_data     (look_data)
  );

  // A plain one-port instance, so that the macros stay whole for the layout
  jmd_ram_sp #(
      .DEPTH(APR_WORDS),
      .WIDTH(WORD_BITS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_we || ram_re),
      .i_we   (ram_we),
      .i_addr (ram_we ? ram_waddr : ram_raddr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  jmd_apri_read u_read (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_odd        (odd_r),
      .i_rd_valid   (i_rd_valid),
      .i_rd_tag     (i_rd_tag),
      .i_rd_slot    (issue_slot),
      .i_ctx_flush  (i_ctx_flush),
      .o_plan       (plan),
      .o_plan_ctx   (plan_ctx),
      .o_plan_bytes (plan_bytes),
      .o_plan_round (plan_round),
      .i_plan_page  (plan_page),
      .i_plan_offset(plan_offset),
      .i_plan_link  (plan_link),
      .o_look_ctx   (look_ctx),
      .o_look_addr  (look_addr),
      .i_look_held  (look_held),
      .i_look_hit   (look_hit),
      .i_look_data  (look_data),
      .o_re         (ram_re),
      .o_raddr      (ram_raddr),
      .i_rdata      (ram_rdata),
      .o_rec_valid  (rec_valid),
      .o_rec_slot   (rec_slot),
      .o_rec_llr    (rec_llr)
  );

  jmd_apri_delay #(
      .DELAY(SOFT_DELAY)
  ) u_delay (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_issue     (i_rd_valid),
      .o_issue_slot(issue_slot),
      .i_rec_valid (rec_valid),
      .i_rec_slot  (rec_slot),
      .i_rec_llr   (rec_llr),
      .o_soft_valid(o_soft_valid),
      .o_soft_llr  (o_soft_llr)
  );

  assign o_ctx_busy = credit_busy | chain_busy;

`ifndef SYNTHESIS
  localparam int HELD_W = $clog2(APR_WORDS * 2 + 1) + 1;
  localparam int SPACE_W = HELD_W + 1;
  localparam int STREAM_W = 32;
  localparam int PAGE_BEATS = 2 * APR_PAGE_WORDS;

  logic [   HELD_W-1:0] held_beats_r    [  NUM_CTX];
  logic [ STREAM_W-1:0] stored_model_r  [  NUM_CTX];
  logic [ STREAM_W-1:0] consumed_model_r[  NUM_CTX];
  logic [  NUM_CTX-1:0] half_model_r;
  logic [APR_PAGES-1:0] page_held_r;
  logic [    CTX_W-1:0] page_owner_r    [APR_PAGES];

  // Beats each context holds in pages, its stream positions, and its half word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_model_r <= '0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        held_beats_r[ctx]     <= '0;
        stored_model_r[ctx]   <= '0;
        consumed_model_r[ctx] <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        logic [STREAM_W-1:0] consumed;
        consumed = consumed_model_r[ctx];
        if (plan && plan_ctx == CTX_W'(ctx)) begin
          consumed = consumed + STREAM_W'(plan_bytes);
          if (plan_round) begin
            consumed = (consumed + STREAM_W'(LLR_PER_BEAT - 1)) & ~STREAM_W'(LLR_PER_BEAT - 1);
          end
        end
        if (i_ctx_flush[ctx]) begin
          half_model_r[ctx]     <= 1'b0;
          held_beats_r[ctx]     <= '0;
          stored_model_r[ctx]   <= '0;
          consumed_model_r[ctx] <= '0;
        end else begin
          if (beat && beat_ctx == CTX_W'(ctx)) begin
            half_model_r[ctx] <= !half_model_r[ctx];
          end
          held_beats_r[ctx] <= held_beats_r[ctx] + HELD_W'(beat && beat_ctx == CTX_W'(ctx)) -
              ((page_free && page_free_ctx == CTX_W'(ctx)) ? HELD_W'(PAGE_BEATS) : '0);
          stored_model_r[ctx] <= stored_model_r[ctx] + STREAM_W'(beat && beat_ctx == CTX_W'(ctx));
          consumed_model_r[ctx] <= consumed;
        end
      end
    end
  end

  // Pages held, from the pool traffic
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      page_held_r <= '0;
    end else begin
      for (int page = 0; page < APR_PAGES; page++) begin
        if (u_chain.pool_flush && page_held_r[page] && page_owner_r[page] == u_chain.pool_flush_ctx) begin
          page_held_r[page] <= 1'b0;
        end
      end
      if (page_free) begin
        page_held_r[page_free_page] <= 1'b0;
      end
      if (u_chain.alloc) begin
        page_held_r[u_chain.pool_page] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (u_chain.alloc) begin
      page_owner_r[u_chain.pool_page] <= beat_ctx;
    end
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_check
    a_space_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        SPACE_W'(u_credit.unspent_r[ctx]) + SPACE_W'(held_beats_r[ctx]) <=
        SPACE_W'(PAGE_BEATS) * (SPACE_W'(APR_RSV_PAGES) + SPACE_W'(u_credit.shared_r[ctx])));
    a_read_within_stored :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        consumed_model_r[ctx] <= STREAM_W'(LLR_PER_BEAT) * stored_model_r[ctx]);
    a_half_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        half_model_r[ctx] == (u_chain.wr_valid_r[ctx] && u_chain.wr_fill_r[ctx][0]));
  end

  a_tready :
  assert property (@(posedge i_clk) i_rst_n |-> o_apr_tready);
  a_pair_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (beat && !beat_index[0]) |-> !half_model_r[beat_ctx]);
  a_pair_completed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (beat && beat_index[0]) |-> half_model_r[beat_ctx]);
  a_alloc_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_chain.alloc |-> !page_held_r[u_chain.pool_page]);
  a_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      page_free |-> page_held_r[page_free_page] && page_owner_r[page_free_page] == page_free_ctx);
  a_store_own_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (beat && !u_chain.alloc) |-> page_held_r[beat_page] && page_owner_r[beat_page] == beat_ctx);
  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_we |-> page_held_r[ram_waddr[ADDR_W-1:WORD_W]] &&
      page_owner_r[ram_waddr[ADDR_W-1:WORD_W]] == u_write.entry_ctx_r[u_write.head_r]);
  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (u_read.fetch && (u_read.read1 ? u_read.plan_live_r : u_read.cur_live_r) &&
       !i_ctx_flush[look_ctx]) |->
      page_held_r[look_addr[ADDR_W-1:WORD_W]] && page_owner_r[look_addr[ADDR_W-1:WORD_W]] == look_ctx);
  a_pool_covers_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chain_busy == '0 |-> 32'(pool_free_count) + 32'(u_credit.shared_used) >=
      32'(APR_SHARED_PAGES));
  a_ram_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ram_we && ram_re));
`endif

endmodule
