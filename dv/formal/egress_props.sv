// Formal harness of the page handling of jmd_egress
module egress_props
  import jmd_pkg::*;
#(
    parameter bit CHAIN = 1'b1
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_valid,
    input soft_vec_t                i_vec,
    input logic                     i_rsv,
    input logic      [   CTX_W-1:0] i_rsv_ctx,
    input logic      [         4:0] i_rsv_words,
    input logic                     i_llr_tready,
    input logic                     i_lcr_valid,
    input logic      [   CTX_W-1:0] i_lcr_ctx,
    input logic      [CREDIT_W-1:0] i_lcr_count,
    input logic      [         7:0] i_egr_rsv   [NUM_CTX],
    input logic      [         7:0] i_egr_ceil  [NUM_CTX],
    input logic      [ EPOCH_W-1:0] i_ctx_epoch [NUM_CTX],
    input logic      [ NUM_CTX-1:0] i_ctx_flush
);

  localparam int PAGES = EGR_PAGES;
  localparam int PAGE_W = EGR_PAGE_W;
  localparam int SLOT_W = $clog2(EGR_PAGE_WORDS) + 1;
  localparam int OFFSET_W = SLOT_W - 1;
  localparam int ORDER_W = PAGE_W + 1;
  localparam int COUNT_W = $clog2(PAGES + 1);
  localparam int WORDS_W = $clog2(EGR_WORDS + 1);
  localparam int BUFFER_DEPTH = 4;
  localparam int PTR_W = $clog2(BUFFER_DEPTH);
  localparam int META_HALF = 0;
  localparam logic [SLOT_W-1:0] PAGE_END = SLOT_W'(EGR_PAGE_WORDS);
  localparam logic [OFFSET_W-1:0] LAST_OFFSET = OFFSET_W'(EGR_PAGE_WORDS - 1);

  // verilator lint_off PROCASSINIT
  logic                    init_r = 1'b1;
  // verilator lint_on PROCASSINIT
  logic                    unused;
  logic [             5:0] words_avail   [               NUM_CTX];
  logic                    llr_tvalid;
  logic [  LLR_DATA_W-1:0] llr_tdata;
  logic [LLR_PER_BEAT-1:0] llr_tkeep;
  logic                    llr_tlast;
  logic [       CTX_W-1:0] llr_tid;
  logic                    lab_valid;
  logic [       CTX_W-1:0] lab_ctx;
  logic [     NUM_CTX-1:0] ctx_busy;
  logic                    stat_vec;
  logic [       CTX_W-1:0] stat_vec_ctx;
  logic                    stat_blk;
  logic [       CTX_W-1:0] stat_blk_ctx;

  // Pool traffic of the unit
  logic                    alloc;
  logic [      PAGE_W-1:0] alloc_page;
  logic [       CTX_W-1:0] alloc_ctx;
  logic                    free;
  logic [      PAGE_W-1:0] free_page;
  logic [       CTX_W-1:0] free_ctx;
  logic                    flush;
  logic [       CTX_W-1:0] flush_ctx;

  // Shadow of the pages the unit holds
  logic [       PAGES-1:0] held_r;
  logic [       CTX_W-1:0] owner_r       [                 PAGES];
  logic [     ORDER_W-1:0] seq_r         [                 PAGES];
  logic [      PAGE_W-1:0] place_page_r  [NUM_CTX * 2 ** ORDER_W];
  logic [             1:0] rsv_gap_r;

  // Last-word releases on their way, from the pick register and the beat
  // buffer, and the pages left in each chain
  logic                    pick_frees;
  logic [BUFFER_DEPTH-1:0] beat_frees;
  logic [      PAGE_W-1:0] beat_page     [          BUFFER_DEPTH];
  logic [       CTX_W-1:0] beat_ctx      [          BUFFER_DEPTH];
  logic [       PAGES-1:0] in_flight;
  logic [       PAGES-1:0] mine;
  logic [     COUNT_W-1:0] pages_r       [               NUM_CTX];
  logic [     COUNT_W-1:0] owned_count   [               NUM_CTX];
  logic [            15:0] pages_total;
  logic [             2:0] frees_held    [               NUM_CTX];
  logic [     NUM_CTX-1:0] chain_live;
  logic [     ORDER_W-1:0] first_seq     [               NUM_CTX];
  logic [     ORDER_W-1:0] length        [               NUM_CTX];
  logic [             2:0] beats_held    [               NUM_CTX];

  jmd_egress u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid),
      .i_vec         (i_vec),
      .o_words_avail (words_avail),
      .i_rsv         (i_rsv),
      .i_rsv_ctx     (i_rsv_ctx),
      .i_rsv_words   (i_rsv_words),
      .o_llr_tvalid  (llr_tvalid),
      .i_llr_tready  (i_llr_tready),
      .o_llr_tdata   (llr_tdata),
      .o_llr_tkeep   (llr_tkeep),
      .o_llr_tlast   (llr_tlast),
      .o_llr_tid     (llr_tid),
      .i_lcr_valid   (i_lcr_valid),
      .i_lcr_ctx     (i_lcr_ctx),
      .i_lcr_count   (i_lcr_count),
      .o_lab_valid   (lab_valid),
      .o_lab_ctx     (lab_ctx),
      .i_egr_rsv     (i_egr_rsv),
      .i_egr_ceil    (i_egr_ceil),
      .i_ctx_epoch   (i_ctx_epoch),
      .i_ctx_flush   (i_ctx_flush),
      .o_ctx_busy    (ctx_busy),
      .o_stat_vec    (stat_vec),
      .o_stat_vec_ctx(stat_vec_ctx),
      .o_stat_blk    (stat_blk),
      .o_stat_blk_ctx(stat_blk_ctx)
  );

  assign unused = ^{llr_tvalid, llr_tdata, llr_tkeep, llr_tlast, llr_tid, lab_valid, lab_ctx, ctx_busy,
                    stat_vec, stat_vec_ctx, stat_blk, stat_blk_ctx};

  assign alloc = u_dut.alloc;
  assign alloc_page = u_dut.pool_page;
  assign alloc_ctx = u_dut.alloc_ctx;
  assign free = u_dut.page_free;
  assign free_page = u_dut.release_page;
  assign free_ctx = u_dut.release_ctx;
  assign flush = u_dut.finish;
  assign flush_ctx = u_dut.finish_ctx;

  // Reset in the first cycle
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_gap_r <= 2'd3;
    end else if (i_rsv) begin
      rsv_gap_r <= '0;
    end else if (rsv_gap_r != 2'd3) begin
      rsv_gap_r <= rsv_gap_r + 1'b1;
    end
  end

  // Users of the unit
  // m_reserve_spacing: jmd_sched reserves at most once every four cycles.
  // m_reserve_fits: a reservation is for at least one word and never for
  // more than o_words_avail shows.
  // m_write_reserved: the packer is cut, so its words come in any order and
  // with any metadata, but a group's words arrive only after its
  // reservation took their pages, so a word is written only where the
  // writer of its context has an allocated slot (a_write_reserved).
  // m_alloc_offered is no rule of the users. It stands for the space
  // accounting, which should leave a page in the pool whenever one is taken
  // (a_alloc_ready in simulation) and is not proved here.
  always_comb begin
    if (i_rst_n) begin
      m_reserve_spacing : assume (!i_rsv || rsv_gap_r == 2'd3);
      m_reserve_fits :
      assume (!u_dut.u_rsv.reserve || (i_rsv_words != '0 && 6'(i_rsv_words) <= words_avail[i_rsv_ctx]));
      m_write_reserved : assume (!u_dut.write || u_dut.u_chain.wr_slot_r[u_dut.wr_ctx] != PAGE_END);
      m_alloc_offered : assume (!CHAIN || !alloc || u_dut.pool_valid);
    end
  end

  // Shadow of the pool traffic
  page_shadow #(
      .PAGES   (PAGES),
      .CONTEXTS(NUM_CTX)
  ) u_shadow (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc      (alloc),
      .i_alloc_page (alloc_page),
      .i_alloc_ctx  (alloc_ctx),
      .i_free       (free),
      .i_free_page  (free_page),
      .i_free_ctx   (free_ctx),
      .i_flush      (flush),
      .i_flush_ctx  (flush_ctx),
      .i_chain_valid(u_dut.u_chain.rsv_valid_r),
      .i_last_page  (u_dut.u_chain.rsv_page_r),
      .i_in_flight  (in_flight),
      .o_held       (held_r),
      .o_owner      (owner_r),
      .o_seq        (seq_r),
      .o_place_page (place_page_r),
      .o_mine       (mine),
      .o_pages      (pages_r),
      .o_owned_count(owned_count),
      .o_pages_total(pages_total)
  );

  // A word's last beat is the high one, or the low one of a half word
  always_comb begin
    pick_frees = u_dut.u_out.picked_r && u_dut.u_out.picked_slot_r == LAST_OFFSET &&
        (u_dut.u_out.picked_high_r ||
         (u_dut.u_out.picked_low_r && u_dut.u_out.picked_meta_r[META_HALF]));
    in_flight = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      beats_held[ctx] = '0;
      frees_held[ctx] = '0;
    end
    if (pick_frees) begin
      in_flight[u_dut.u_out.picked_page_r] = 1'b1;
      frees_held[u_dut.u_out.picked_ctx_r] = 3'd1;
    end
    for (int entry = 0; entry < BUFFER_DEPTH; entry++) begin
      logic [PTR_W-1:0] index;
      index = PTR_W'(u_dut.u_out.head_r + PTR_W'(entry));
      beat_page[entry] = u_dut.u_out.buffer_r[index].page;
      beat_ctx[entry] = u_dut.u_out.buffer_r[index].ctx;
      beat_frees[entry] = 32'(entry) < 32'(u_dut.u_out.count_r) &&
          u_dut.u_out.buffer_r[index].release_word &&
          u_dut.u_out.buffer_r[index].slot == LAST_OFFSET;
      if (beat_frees[entry]) begin
        in_flight[beat_page[entry]] = 1'b1;
        frees_held[beat_ctx[entry]] = frees_held[beat_ctx[entry]] + 1'b1;
      end
      if (32'(entry) < 32'(u_dut.u_out.count_r)) begin
        beats_held[beat_ctx[entry]] = beats_held[beat_ctx[entry]] + 1'b1;
      end
    end
  end

  // Properties. The two pool rules on flushes need no chain invariants, so
  // a task without CHAIN proves them alone.
  always_comb begin
    if (i_rst_n) begin
      p_free_not_flushed : assert (!(free && flush && free_ctx == flush_ctx));
      p_flush_no_alloc : assert (!(flush && alloc && alloc_ctx == flush_ctx));
    end
  end

  if (CHAIN) begin : g_owner
    always_comb begin
      if (i_rst_n) begin
        p_free_held : assert (!free || held_r[free_page]);
        p_free_owner : assert (!free || owner_r[free_page] == free_ctx);
        p_free_not_taken : assert (!(free && alloc && free_page == alloc_page));
        p_alloc_not_held : assert (!alloc || !held_r[alloc_page]);
      end
    end
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
    logic [ORDER_W-1:0] written;
    logic               live;
    logic               reading;

    assign live = u_dut.u_chain.rsv_valid_r[ctx];
    assign reading = u_dut.u_chain.rd_slot_r[ctx] != PAGE_END;
    assign chain_live[ctx] = live && reading;
    assign first_seq[ctx] = seq_r[u_dut.u_chain.rd_page_r[ctx]];
    assign length[ctx] = seq_r[u_dut.u_chain.rsv_page_r[ctx]] - first_seq[ctx];
    assign written = seq_r[u_dut.u_chain.wr_page_r[ctx]] - first_seq[ctx];

    // Beats in flight per context, which gate the flush
    always_comb begin
      if (i_rst_n) begin
        h_beats : assert (u_dut.u_out.inflight_r[ctx] == 3'(beats_held[ctx]));
      end
    end

    // Chain invariants for the induction. A reader at the end of the newest
    // page waits there until its last word leaves or a new page comes. The
    // head metadata matches the RAM except in the cycle after a pick moved
    // the reader, when its read is still on the way.
    if (CHAIN) begin : g_chain
      always_comb begin
        if (i_rst_n) begin
          h_idle :
          assert (live || (!reading && u_dut.u_chain.wr_slot_r[ctx] == PAGE_END && u_dut.u_rsv.ready_r[ctx] == '0));
          h_reader_done :
          assert (!live || reading || (u_dut.u_chain.rd_page_r[ctx] == u_dut.u_chain.rsv_page_r[ctx] &&
            u_dut.u_chain.wr_page_r[ctx] == u_dut.u_chain.rsv_page_r[ctx] &&
            u_dut.u_chain.wr_slot_r[ctx] == PAGE_END && u_dut.u_rsv.ready_r[ctx] == '0 &&
            in_flight[u_dut.u_chain.rsv_page_r[ctx]] && held_r[u_dut.u_chain.rsv_page_r[ctx]] &&
            owner_r[u_dut.u_chain.rsv_page_r[ctx]] == CTX_W'(ctx)));
          h_ends :
          assert (!live || !reading || (mine[u_dut.u_chain.rd_page_r[ctx]] && mine[u_dut.u_chain.wr_page_r[ctx]] &&
            mine[u_dut.u_chain.rsv_page_r[ctx]] && owner_r[u_dut.u_chain.rd_page_r[ctx]] == CTX_W'(ctx) &&
            owner_r[u_dut.u_chain.wr_page_r[ctx]] == CTX_W'(ctx) &&
            owner_r[u_dut.u_chain.rsv_page_r[ctx]] == CTX_W'(ctx)));
          h_order :
          assert (!live || !reading || (written <= length[ctx] &&
            (u_dut.u_chain.wr_slot_r[ctx] != PAGE_END || u_dut.u_chain.wr_page_r[ctx] == u_dut.u_chain.rsv_page_r[ctx])));
          h_slots :
          assert (u_dut.u_chain.rd_slot_r[ctx] <= PAGE_END && u_dut.u_chain.wr_slot_r[ctx] <= PAGE_END &&
            (!live || !reading || WORDS_W'(written) * WORDS_W'(EGR_PAGE_WORDS) +
             WORDS_W'(u_dut.u_chain.wr_slot_r[ctx]) >= WORDS_W'(u_dut.u_chain.rd_slot_r[ctx])));
          h_ready :
          assert (!live || !reading || u_dut.u_rsv.ready_r[ctx] ==
            WORDS_W'(written) * WORDS_W'(EGR_PAGE_WORDS) + WORDS_W'(u_dut.u_chain.wr_slot_r[ctx]) -
            WORDS_W'(u_dut.u_chain.rd_slot_r[ctx]));
          h_pages :
          assert (pages_r[ctx] ==
            ((live && reading) ? COUNT_W'(length[ctx]) + 1'b1 : '0) + COUNT_W'(frees_held[ctx]));
          h_pool_pages : assert (u_dut.u_pool.owner_count_r[ctx] == pages_r[ctx]);
          h_owned : assert (pages_r[ctx] == owned_count[ctx]);
          h_second :
          assert (!u_dut.u_store.second_r[ctx] || (live && reading &&
            u_dut.u_rsv.ready_r[ctx] != '0 && !u_dut.u_store.head_meta[ctx][META_HALF]));
          h_same :
          assert (!live || !reading ||
            ((written == '0) == (u_dut.u_chain.wr_page_r[ctx] == u_dut.u_chain.rd_page_r[ctx]) &&
             (length[ctx] == '0) == (u_dut.u_chain.rsv_page_r[ctx] == u_dut.u_chain.rd_page_r[ctx]) &&
             (written == length[ctx]) == (u_dut.u_chain.wr_page_r[ctx] == u_dut.u_chain.rsv_page_r[ctx])));
          h_head_meta :
          assert (u_dut.u_rsv.ready_r[ctx] == '0 || u_dut.u_rsv.flush_wait_r[ctx] ||
            (u_dut.u_out.picked_r && u_dut.u_out.picked_ctx_r == CTX_W'(ctx) &&
             !u_dut.u_store.second_r[ctx]) ||
            u_dut.u_store.head_meta[ctx] == u_dut.u_store.u_meta_ram.g_flops.mem_r[{u_dut.u_chain.rd_page_r[ctx],
            u_dut.u_chain.rd_slot_r[ctx][OFFSET_W-1:0]}]);
        end
      end
    end
  end

  if (CHAIN) begin : g_chain_pages

    // Every page a context holds lies in its chain, from the reader to the
    // newest page, or has its last word on the way out. Written once per page,
    // with the context taken from the page's owner.
    for (genvar page = 0; page < PAGES; page++) begin : g_page
      logic [  CTX_W-1:0] ctx;
      logic [ORDER_W-1:0] place;
      logic [ PAGE_W-1:0] next;

      assign ctx   = owner_r[page];
      assign place = seq_r[page] - first_seq[ctx];
      assign next  = u_dut.u_chain.link_r[page];

      always_comb begin
        if (i_rst_n) begin
          p_page_reachable : assert (!mine[page] || (chain_live[ctx] && place <= length[ctx]));
          h_link :
          assert (!mine[page] || !chain_live[ctx] || place >= length[ctx] ||
            (held_r[next] && !in_flight[next] && owner_r[next] == ctx &&
             seq_r[next] == seq_r[page] + 1'b1));
        end
      end
    end

    // No two pages of one chain share a place
    for (genvar page = 0; page < PAGES; page++) begin : g_unique
      always_comb begin
        if (i_rst_n) begin
          h_unique :
          assert (!mine[page] || place_page_r[{owner_r[page], seq_r[page]}] == PAGE_W'(page));
        end
      end
    end

  end

  // Last-word releases on their way name held pages of their context, one
  // release per page
  always_comb begin
    if (i_rst_n) begin
      h_pick_page :
      assert (!CHAIN || !pick_frees || (held_r[u_dut.u_out.picked_page_r] &&
          owner_r[u_dut.u_out.picked_page_r] == u_dut.u_out.picked_ctx_r));
      h_pick_live : assert (!u_dut.u_out.picked_r || !u_dut.u_rsv.flush_wait_r[u_dut.u_out.picked_ctx_r]);
      h_pick_beats :
      assert (!CHAIN || !u_dut.u_out.picked_r ||
          ((u_dut.u_out.picked_low_r || u_dut.u_out.picked_high_r) &&
           !(u_dut.u_out.picked_meta_r[META_HALF] &&
             (u_dut.u_out.picked_high_r || !u_dut.u_out.picked_low_r))));
      h_buffer_room :
      assert (u_dut.u_out.count_r <= 3'(BUFFER_DEPTH) &&
          (!u_dut.u_out.picked_r || (!u_dut.u_store.odd_r && u_dut.u_out.count_r <= 3'(BUFFER_DEPTH - 2))));
    end
  end

  for (genvar entry = 0; entry < BUFFER_DEPTH; entry++) begin : g_entry
    always_comb begin
      if (i_rst_n) begin
        h_beat_page :
        assert (!CHAIN || !beat_frees[entry] ||
            (held_r[beat_page[entry]] && owner_r[beat_page[entry]] == beat_ctx[entry]));
        h_beat_once_pick :
        assert (!CHAIN || !beat_frees[entry] || !pick_frees || beat_page[entry] != u_dut.u_out.picked_page_r);
      end
    end

    for (genvar other = entry + 1; other < BUFFER_DEPTH; other++) begin : g_other
      always_comb begin
        if (i_rst_n) begin
          h_beat_once :
          assert (!CHAIN || !beat_frees[entry] || !beat_frees[other] || beat_page[entry] != beat_page[other]);
        end
      end
    end
  end

  // Pool state follows the shadow
  if (CHAIN) begin : g_chain_pool
    for (genvar page = 0; page < PAGES; page++) begin : g_pool
      always_comb begin
        if (i_rst_n) begin
          h_pool_owner : assert (!held_r[page] || u_dut.u_pool.owner_r[page] == owner_r[page]);
        end
      end
    end

    always_comb begin
      if (i_rst_n) begin
        h_free_map : assert (u_dut.u_pool.free_r == ~held_r);
        h_free_count : assert (u_dut.u_pool.count_r == COUNT_W'($countones(u_dut.u_pool.free_r)));
        h_pool_count : assert (16'(u_dut.u_pool.count_r) + pages_total == 16'(PAGES));
        h_candidate :
        assert (!u_dut.u_pool.candidate_valid_r || u_dut.u_pool.free_r[u_dut.u_pool.candidate_r]);
      end
    end
  end

endmodule
