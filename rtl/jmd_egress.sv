// Egress with per-context LLR buffers in 16-word pages, reservation and output.
//
// A reservation from the scheduler takes every page its group will touch,
// from the context's reserve first and then from the shared pages up to the
// ceiling, so an issued group always has its words. Packed words are written
// into the context's page chain on even cycles. On odd cycles a round-robin
// pick reads the next word of a context that has a word and a credit, and
// sends as many of its beats as the credits allow. A word left half-sent
// stays at the head of its chain and its second beat goes with a later pick.
// Words are released as their last beat leaves, and a page returns to the
// pool with the release of its last word.
module jmd_egress
  import jmd_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    input  soft_vec_t                    i_vec,
    output logic      [             5:0] o_words_avail [NUM_CTX],
    input  logic                         i_rsv,
    input  logic      [       CTX_W-1:0] i_rsv_ctx,
    input  logic      [             4:0] i_rsv_words,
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
    input  logic      [             7:0] i_egr_rsv     [NUM_CTX],
    input  logic      [             7:0] i_egr_ceil    [NUM_CTX],
    input  logic      [     EPOCH_W-1:0] i_ctx_epoch   [NUM_CTX],
    input  logic      [     NUM_CTX-1:0] i_ctx_flush,
    output logic      [     NUM_CTX-1:0] o_ctx_busy,
    output logic                         o_stat_vec,
    output logic      [       CTX_W-1:0] o_stat_vec_ctx,
    output logic                         o_stat_blk,
    output logic      [       CTX_W-1:0] o_stat_blk_ctx
);

  localparam int META_HALF = 0;
  localparam int PAGE_W = EGR_PAGE_W;
  localparam int SLOT_W = $clog2(EGR_PAGE_WORDS) + 1;
  localparam int OFFSET_W = SLOT_W - 1;
  localparam int ADDR_W = $clog2(EGR_WORDS);
  localparam int WORDS_W = $clog2(EGR_WORDS + 1);
  localparam int PAGES_W = $clog2(EGR_PAGES + 1);
  localparam int RSV_SUM_W = 8 + CTX_W + 1;
  localparam logic [SLOT_W-1:0] PAGE_END = SLOT_W'(EGR_PAGE_WORDS);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(EGR_PAGE_WORDS - 1);
  localparam int AVAIL_MAX = 2 ** EGR_AVAIL_W - 1;
  localparam int AVAIL_PAGES = AVAIL_MAX / EGR_PAGE_WORDS + 1;

  logic                   odd_r;

  // Packer queue
  logic                   wr_valid;
  logic [      CTX_W-1:0] wr_ctx;
  logic [ EGR_WORD_W-1:0] wr_data;
  logic [            2:0] wr_meta;
  logic                   write;
  logic [     ADDR_W-1:0] write_addr;

  // Page pool
  logic                   pool_valid;
  logic [     PAGE_W-1:0] pool_page;
  logic [    PAGES_W-1:0] pool_free_count;
  logic                   alloc;
  logic [            1:0] alloc_left_r;
  logic [      CTX_W-1:0] alloc_ctx_r;
  logic                   page_free;

  // Chains
  logic [     PAGE_W-1:0] link_r          [EGR_PAGES];
  logic [    NUM_CTX-1:0] rsv_valid_r;
  logic [     PAGE_W-1:0] rsv_page_r      [  NUM_CTX];
  logic [     SLOT_W-1:0] rsv_slot_r      [  NUM_CTX];
  logic [     PAGE_W-1:0] wr_page_r       [  NUM_CTX];
  logic [     SLOT_W-1:0] wr_slot_r       [  NUM_CTX];
  logic [     PAGE_W-1:0] rd_page_r       [  NUM_CTX];
  logic [     SLOT_W-1:0] rd_slot_r       [  NUM_CTX];
  logic [    NUM_CTX-1:0] rsv_valid_nxt;
  logic [     PAGE_W-1:0] rsv_page_nxt    [  NUM_CTX];
  logic [     SLOT_W-1:0] rsv_slot_nxt    [  NUM_CTX];
  logic [     PAGE_W-1:0] wr_page_nxt     [  NUM_CTX];
  logic [     SLOT_W-1:0] wr_slot_nxt     [  NUM_CTX];
  logic [     PAGE_W-1:0] rd_page_nxt     [  NUM_CTX];
  logic [     SLOT_W-1:0] rd_slot_nxt     [  NUM_CTX];

  // Space accounting
  logic [    PAGES_W-1:0] held_rsv_r      [  NUM_CTX];
  logic [    PAGES_W-1:0] held_shared_r   [  NUM_CTX];
  logic [    WORDS_W-1:0] words_rsv_r     [  NUM_CTX];
  logic [    WORDS_W-1:0] ready_r         [  NUM_CTX];
  logic [    PAGES_W-1:0] shared_used_r;
  logic [  RSV_SUM_W-1:0] rsv_sum;
  logic [    PAGES_W-1:0] shared_total_r;
  logic [    PAGES_W-1:0] shared_free;
  logic [EGR_AVAIL_W-1:0] avail_r         [  NUM_CTX];

  // Reservation
  logic                   reserve;
  logic [      CTX_W-1:0] rsv_ctx;
  logic [    NUM_CTX-1:0] rsv_here;
  logic [    NUM_CTX-1:0] rsv_fits;
  logic [            1:0] rsv_new_pages   [  NUM_CTX];
  logic [     SLOT_W-1:0] rsv_final_slot  [  NUM_CTX];
  logic [            1:0] take_rsv        [  NUM_CTX];
  logic [            1:0] take_shared     [  NUM_CTX];
  logic                   grow;
  logic [            1:0] grow_pages;
  logic [            1:0] grow_shared;
  logic                   free_shared;
  logic [    PAGES_W-1:0] finish_shared;

  // Pick and head metadata
  logic [    NUM_CTX-1:0] pick_req;
  logic [    NUM_CTX-1:0] pick_grant;
  logic                   pick;
  logic [      CTX_W-1:0] pick_ctx;
  logic [     ADDR_W-1:0] pick_addr;
  logic [    NUM_CTX-1:0] second_r;
  logic [    NUM_CTX-1:0] split_req;
  logic [    NUM_CTX-1:0] pick_done;
  logic                   pick_low;
  logic                   pick_high;
  logic [            2:0] head_meta_r     [  NUM_CTX];
  logic [            2:0] head_meta       [  NUM_CTX];
  logic                   picked_r;
  logic [      CTX_W-1:0] picked_ctx_r;
  logic                   meta_re;
  logic                   meta_read_r;
  logic [      CTX_W-1:0] meta_read_ctx_r;
  logic [            2:0] meta_rdata;
  logic [ EGR_WORD_W-1:0] ram_rdata;
  logic                   room;
  logic [    NUM_CTX-1:0] credit_one;
  logic [    NUM_CTX-1:0] credit_two;
  logic [    NUM_CTX-1:0] out_idle;
  logic                   release_word;
  logic [      CTX_W-1:0] release_ctx;
  logic [     PAGE_W-1:0] release_page;
  logic [   OFFSET_W-1:0] release_slot;

  // Flush
  logic [    NUM_CTX-1:0] flush_wait_r;
  logic [    NUM_CTX-1:0] lab_wait_r;
  logic [    NUM_CTX-1:0] finish_ready;
  logic                   finish;
  logic [      CTX_W-1:0] finish_ctx;
  logic                   lab_send;
  logic [      CTX_W-1:0] lab_ctx;
  logic                   lab_valid_r;
  logic [      CTX_W-1:0] lab_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      odd_r <= 1'b0;
    end else begin
      odd_r <= !odd_r;
    end
  end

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

  // Reservation takes the open page's words first, then whole new pages.
  // Every context works out its own take from the request words, and only
  // the one-hot select follows i_rsv_ctx, which arrives late in the cycle.
  assign rsv_ctx = i_rsv_ctx;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      logic [SLOT_W-1:0] left;
      logic [       4:0] over;
      logic              two;
      logic              rsv_one;
      logic              rsv_two;
      left = PAGE_END - rsv_slot_r[ctx];
      over = i_rsv_words - 5'(left);
      two = over > 5'(EGR_PAGE_WORDS);
      rsv_one = (PAGES_W + 1)'(i_egr_rsv[ctx]) > (PAGES_W + 1)'(held_rsv_r[ctx]);
      rsv_two = (PAGES_W + 1)'(i_egr_rsv[ctx]) > (PAGES_W + 1)'(held_rsv_r[ctx]) + 1'b1;
      rsv_here[ctx] = i_rsv && i_rsv_ctx == CTX_W'(ctx) && !i_ctx_flush[ctx] && !flush_wait_r[ctx];
      rsv_fits[ctx] = SLOT_W'(i_rsv_words) <= left;
      rsv_new_pages[ctx] = two ? 2'd2 : 2'd1;
      rsv_final_slot[ctx] = two ? SLOT_W'(over - 5'(EGR_PAGE_WORDS)) : SLOT_W'(over);
      take_rsv[ctx] = (two && rsv_two) ? 2'd2 : 2'(rsv_one);
      take_shared[ctx] = rsv_new_pages[ctx] - take_rsv[ctx];
    end
  end

  always_comb begin
    reserve = 1'b0;
    grow = 1'b0;
    grow_pages = '0;
    grow_shared = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      reserve = reserve | rsv_here[ctx];
      if (rsv_here[ctx] && !rsv_fits[ctx]) begin
        grow = 1'b1;
        grow_pages = grow_pages | rsv_new_pages[ctx];
        grow_shared = grow_shared | take_shared[ctx];
      end
    end
  end

  // Pages are taken from the pool over the next one or two cycles. The
  // accounting above already counts them, and no word goes there before
  // the group has passed the pipeline.
  assign alloc = alloc_left_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_left_r <= '0;
    end else if (grow) begin
      alloc_left_r <= grow_pages;
    end else if (alloc) begin
      alloc_left_r <= alloc_left_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grow) begin
      alloc_ctx_r <= rsv_ctx;
    end
  end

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
      .i_alloc_owner(alloc_ctx_r),
      .i_free       (page_free),
      .i_free_page  ('{release_page}),
      .i_flush      (finish),
      .i_flush_owner(finish_ctx),
      .o_free_count (pool_free_count)
  );

  // Word write from the packer
  assign write = !odd_r && wr_valid;
  assign write_addr = {wr_page_r[wr_ctx], wr_slot_r[wr_ctx][OFFSET_W-1:0]};

  // Pick on odd cycles
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      head_meta[ctx] = (meta_read_r && meta_read_ctx_r == CTX_W'(ctx)) ?
          meta_rdata : head_meta_r[ctx];
      pick_req[ctx] = odd_r && room && ready_r[ctx] != '0 && credit_one[ctx] &&
          !flush_wait_r[ctx] && !i_ctx_flush[ctx];
      split_req[ctx] = !second_r[ctx] && !head_meta[ctx][META_HALF] && !credit_two[ctx];
    end
  end

  jmd_rr_arb #(
      .N(NUM_CTX)
  ) u_pick_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (pick_req),
      .i_advance    (pick),
      .o_grant      (pick_grant),
      .o_grant_idx  (pick_ctx),
      .o_grant_valid(pick)
  );

  assign pick_addr = {rd_page_r[pick_ctx], rd_slot_r[pick_ctx][OFFSET_W-1:0]};

  // Beats of the pick. A full word on a single credit sends its low beat and
  // keeps its place, and the pick that finds it half-sent sends the high beat.
  assign pick_done = pick_grant & ~split_req;
  assign pick_low  = !second_r[pick_ctx];
  assign pick_high = !head_meta[pick_ctx][META_HALF] && !split_req[pick_ctx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_r <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (finish && finish_ctx == CTX_W'(ctx)) begin
          second_r[ctx] <= 1'b0;
        end else if (pick_grant[ctx]) begin
          second_r[ctx] <= split_req[ctx];
        end
      end
    end
  end

  jmd_ram_sp #(
      .DEPTH(EGR_WORDS),
      .WIDTH(EGR_WORD_W)
  ) u_word_ram (
      .i_clk  (i_clk),
      .i_en   (write || pick),
      .i_we   (write),
      .i_addr (write ? write_addr : pick_addr),
      .i_wdata(wr_data),
      .o_rdata(ram_rdata)
  );

  // A head word's metadata comes with its write when the context had no
  // word waiting, or is read back in the cycle after a pick.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      picked_r    <= 1'b0;
      meta_read_r <= 1'b0;
    end else begin
      picked_r    <= pick;
      meta_read_r <= meta_re;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      picked_ctx_r <= pick_ctx;
    end
    if (meta_re) begin
      meta_read_ctx_r <= picked_ctx_r;
    end
  end

  assign meta_re = picked_r && ready_r[picked_ctx_r] != '0 && !i_ctx_flush[picked_ctx_r];

  jmd_ram_1r1w #(
      .DEPTH(EGR_WORDS),
      .WIDTH(3)
  ) u_meta_ram (
      .i_clk  (i_clk),
      .i_we   (write),
      .i_waddr(write_addr),
      .i_wdata(wr_meta),
      .i_re   (meta_re),
      .i_raddr({rd_page_r[picked_ctx_r], rd_slot_r[picked_ctx_r][OFFSET_W-1:0]}),
      .o_rdata(meta_rdata)
  );

  always_ff @(posedge i_clk) begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (write && wr_ctx == CTX_W'(ctx) && ready_r[ctx] == '0) begin
        head_meta_r[ctx] <= wr_meta;
      end else if (meta_read_r && meta_read_ctx_r == CTX_W'(ctx)) begin
        head_meta_r[ctx] <= meta_rdata;
      end
    end
  end

  jmd_egress_out u_out (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pick        (pick),
      .i_pick_ctx    (pick_ctx),
      .i_pick_meta   (head_meta[pick_ctx]),
      .i_pick_low    (pick_low),
      .i_pick_high   (pick_high),
      .i_pick_page   (rd_page_r[pick_ctx]),
      .i_pick_slot   (rd_slot_r[pick_ctx][OFFSET_W-1:0]),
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

  assign page_free = release_word && release_slot == OFFSET_W'(EGR_PAGE_WORDS - 1);

  // Pointer updates. A pointer that reaches the end of the newest page
  // waits at slot 16 and moves on when the next page is allocated.
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      logic alloc_here;
      logic write_here;
      logic pick_here;
      logic free_here;

      alloc_here = alloc && alloc_ctx_r == CTX_W'(ctx);
      write_here = write && wr_ctx == CTX_W'(ctx);
      pick_here = pick_done[ctx];
      free_here = page_free && release_ctx == CTX_W'(ctx);

      rsv_valid_nxt[ctx] = rsv_valid_r[ctx];
      rsv_page_nxt[ctx] = rsv_page_r[ctx];
      rsv_slot_nxt[ctx] = rsv_slot_r[ctx];
      wr_page_nxt[ctx] = wr_page_r[ctx];
      wr_slot_nxt[ctx] = wr_slot_r[ctx];
      rd_page_nxt[ctx] = rd_page_r[ctx];
      rd_slot_nxt[ctx] = rd_slot_r[ctx];

      // Reservation
      if (rsv_here[ctx]) begin
        rsv_slot_nxt[ctx] = rsv_fits[ctx] ? rsv_slot_r[ctx] + SLOT_W'(i_rsv_words) :
            rsv_final_slot[ctx];
      end

      // Writer
      if (write_here) begin
        if (wr_slot_r[ctx] != LAST_SLOT) begin
          wr_slot_nxt[ctx] = wr_slot_r[ctx] + 1'b1;
        end else if (rsv_valid_r[ctx] && rsv_page_r[ctx] != wr_page_r[ctx]) begin
          wr_page_nxt[ctx] = link_r[wr_page_r[ctx]];
          wr_slot_nxt[ctx] = '0;
        end else begin
          wr_slot_nxt[ctx] = PAGE_END;
        end
      end

      // Reader
      if (pick_here) begin
        if (rd_slot_r[ctx] != LAST_SLOT) begin
          rd_slot_nxt[ctx] = rd_slot_r[ctx] + 1'b1;
        end else if (rsv_valid_r[ctx] && rsv_page_r[ctx] != rd_page_r[ctx]) begin
          rd_page_nxt[ctx] = link_r[rd_page_r[ctx]];
          rd_slot_nxt[ctx] = '0;
        end else begin
          rd_slot_nxt[ctx] = PAGE_END;
        end
      end

      // The newest page left the chain
      if (free_here && rsv_valid_r[ctx] && rsv_page_r[ctx] == release_page) begin
        rsv_valid_nxt[ctx] = 1'b0;
      end

      // New page at the end of the chain
      if (alloc_here) begin
        rsv_valid_nxt[ctx] = 1'b1;
        rsv_page_nxt[ctx]  = pool_page;
        if (wr_slot_nxt[ctx] == PAGE_END) begin
          wr_page_nxt[ctx] = pool_page;
          wr_slot_nxt[ctx] = '0;
        end
        if (rd_slot_nxt[ctx] == PAGE_END) begin
          rd_page_nxt[ctx] = pool_page;
          rd_slot_nxt[ctx] = '0;
        end
      end

      if (finish && finish_ctx == CTX_W'(ctx)) begin
        rsv_valid_nxt[ctx] = 1'b0;
        rsv_slot_nxt[ctx]  = PAGE_END;
        wr_slot_nxt[ctx]   = PAGE_END;
        rd_slot_nxt[ctx]   = PAGE_END;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_valid_r <= '0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        rsv_page_r[ctx] <= '0;
        rsv_slot_r[ctx] <= PAGE_END;
        wr_page_r[ctx]  <= '0;
        wr_slot_r[ctx]  <= PAGE_END;
        rd_page_r[ctx]  <= '0;
        rd_slot_r[ctx]  <= PAGE_END;
      end
    end else begin
      rsv_valid_r <= rsv_valid_nxt;
      rsv_page_r  <= rsv_page_nxt;
      rsv_slot_r  <= rsv_slot_nxt;
      wr_page_r   <= wr_page_nxt;
      wr_slot_r   <= wr_slot_nxt;
      rd_page_r   <= rd_page_nxt;
      rd_slot_r   <= rd_slot_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc && rsv_valid_r[alloc_ctx_r]) begin
      link_r[rsv_page_r[alloc_ctx_r]] <= pool_page;
    end
  end

  // Space accounting. A freed page goes back as a shared page first.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shared_used_r <= '0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        held_rsv_r[ctx]    <= '0;
        held_shared_r[ctx] <= '0;
        words_rsv_r[ctx]   <= '0;
        ready_r[ctx]       <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        logic grow_here;
        logic free_here;
        logic free_shared_here;
        grow_here = rsv_here[ctx] && !rsv_fits[ctx];
        free_here = page_free && release_ctx == CTX_W'(ctx);
        free_shared_here = free_here && held_shared_r[ctx] != '0;

        if (finish && finish_ctx == CTX_W'(ctx)) begin
          held_rsv_r[ctx]    <= '0;
          held_shared_r[ctx] <= '0;
          words_rsv_r[ctx]   <= '0;
          ready_r[ctx]       <= '0;
        end else begin
          held_rsv_r[ctx] <= held_rsv_r[ctx] + (grow_here ? PAGES_W'(take_rsv[ctx]) : '0) -
              PAGES_W'(free_here && !free_shared_here);
          held_shared_r[ctx] <= held_shared_r[ctx] +
              (grow_here ? PAGES_W'(take_shared[ctx]) : '0) - PAGES_W'(free_shared_here);
          words_rsv_r[ctx] <= words_rsv_r[ctx] + (rsv_here[ctx] ? WORDS_W'(i_rsv_words) : '0) -
              WORDS_W'(release_word && release_ctx == CTX_W'(ctx));
          ready_r[ctx] <= ready_r[ctx] + WORDS_W'(write && wr_ctx == CTX_W'(ctx)) -
              WORDS_W'(pick_done[ctx]);
        end
      end
      shared_used_r <= shared_used_r - finish_shared - PAGES_W'(free_shared) +
          PAGES_W'(grow_shared);
    end
  end

  // A flushed context neither frees nor reserves in the cycle it finishes,
  // since it has no beat in flight and takes no reservation.
  assign free_shared = page_free && held_shared_r[release_ctx] != '0 &&
      !(finish && finish_ctx == release_ctx);
  assign finish_shared = finish ? held_shared_r[finish_ctx] : '0;

  // Shared pages are what the reserves leave of the pool
  always_comb begin
    rsv_sum = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      rsv_sum = rsv_sum + RSV_SUM_W'(i_egr_rsv[ctx]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shared_total_r <= '0;
    end else begin
      shared_total_r <= (rsv_sum < RSV_SUM_W'(EGR_PAGES)) ?
          PAGES_W'(RSV_SUM_W'(EGR_PAGES) - rsv_sum) : '0;
    end
  end

  assign shared_free = (shared_total_r > shared_used_r) ? shared_total_r - shared_used_r : '0;

  // Words a reservation can take now
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        avail_r[ctx] <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        logic [  PAGES_W:0] rsv_pages;
        logic [  PAGES_W:0] shared_pages;
        logic [PAGES_W+1:0] pages;
        logic [ SLOT_W-1:0] left;
        rsv_pages = ((PAGES_W + 1)'(i_egr_rsv[ctx]) > (PAGES_W + 1)'(held_rsv_r[ctx])) ?
            (PAGES_W + 1)'(i_egr_rsv[ctx]) - (PAGES_W + 1)'(held_rsv_r[ctx]) : '0;
        shared_pages = ((PAGES_W + 1)'(i_egr_ceil[ctx]) > (PAGES_W + 1)'(held_shared_r[ctx])) ?
            (PAGES_W + 1)'(i_egr_ceil[ctx]) - (PAGES_W + 1)'(held_shared_r[ctx]) : '0;
        if (shared_pages > (PAGES_W + 1)'(shared_free)) begin
          shared_pages = (PAGES_W + 1)'(shared_free);
        end
        pages = (PAGES_W + 2)'(rsv_pages) + (PAGES_W + 2)'(shared_pages);
        left  = PAGE_END - rsv_slot_r[ctx];
        if (pages >= (PAGES_W + 2)'(AVAIL_PAGES)) begin
          avail_r[ctx] <= EGR_AVAIL_W'(AVAIL_MAX);
        end else begin
          avail_r[ctx] <= EGR_AVAIL_W'(left) + EGR_AVAIL_W'(pages) * EGR_AVAIL_W'(EGR_PAGE_WORDS);
        end
      end
    end
  end

  assign o_words_avail = avail_r;

  // Once a flushed context has no beat left in flight, its pages go back
  // in one cycle, and the abort follows.
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      finish_ready[ctx] = flush_wait_r[ctx] && out_idle[ctx] &&
          !(alloc && alloc_ctx_r == CTX_W'(ctx));
    end
    finish = 1'b0;
    finish_ctx = '0;
    for (int ctx = NUM_CTX - 1; ctx >= 0; ctx--) begin
      if (finish_ready[ctx]) begin
        finish = 1'b1;
        finish_ctx = CTX_W'(ctx);
      end
    end
    lab_send = 1'b0;
    lab_ctx  = '0;
    for (int ctx = NUM_CTX - 1; ctx >= 0; ctx--) begin
      if (lab_wait_r[ctx]) begin
        lab_send = 1'b1;
        lab_ctx  = CTX_W'(ctx);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_wait_r <= '0;
      lab_wait_r   <= '0;
      lab_valid_r  <= 1'b0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (i_ctx_flush[ctx]) begin
          flush_wait_r[ctx] <= 1'b1;
        end else if (finish && finish_ctx == CTX_W'(ctx)) begin
          flush_wait_r[ctx] <= 1'b0;
        end
        if (finish && finish_ctx == CTX_W'(ctx)) begin
          lab_wait_r[ctx] <= 1'b1;
        end else if (lab_send && lab_ctx == CTX_W'(ctx)) begin
          lab_wait_r[ctx] <= 1'b0;
        end
      end
      lab_valid_r <= lab_send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lab_send) begin
      lab_ctx_r <= lab_ctx;
    end
  end

  assign o_lab_valid = lab_valid_r && i_rst_n;
  assign o_lab_ctx   = lab_ctx_r;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      o_ctx_busy[ctx] = words_rsv_r[ctx] != '0 || flush_wait_r[ctx] || lab_wait_r[ctx];
    end
  end

`ifndef SYNTHESIS
  logic [WORDS_W-1:0] words_written_r[NUM_CTX];
  logic [PAGES_W+CTX_W:0] rsv_pages_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        words_written_r[ctx] <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (finish && finish_ctx == CTX_W'(ctx)) begin
          words_written_r[ctx] <= '0;
        end else begin
          words_written_r[ctx] <= words_written_r[ctx] +
              WORDS_W'(write && wr_ctx == CTX_W'(ctx)) -
              WORDS_W'(release_word && release_ctx == CTX_W'(ctx));
        end
      end
    end
  end

  always_comb begin
    rsv_pages_open = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (PAGES_W'(i_egr_rsv[ctx]) > held_rsv_r[ctx]) begin
        rsv_pages_open = rsv_pages_open + (PAGES_W + CTX_W + 1)'(PAGES_W'(i_egr_rsv[ctx]) -
                                                                  held_rsv_r[ctx]);
      end
    end
  end

  // Words whose every beat was picked and that are not released yet, counted
  // a cycle after the pick like the beats in flight
  logic [        3:0] unreleased_r[NUM_CTX];
  logic [NUM_CTX-1:0] pick_done_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_done_q <= '0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        unreleased_r[ctx] <= '0;
      end
    end else begin
      pick_done_q <= pick_done;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        unreleased_r[ctx] <= unreleased_r[ctx] + 4'(pick_done_q[ctx]) -
            4'(release_word && release_ctx == CTX_W'(ctx));
      end
    end
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_check
    a_second_holds_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        second_r[ctx] |-> ready_r[ctx] != '0 && !head_meta[ctx][META_HALF]);
    a_second_on_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (pick_grant[ctx] && second_r[ctx]) |-> credit_one[ctx]);
    a_split_on_one_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (pick_grant[ctx] && split_req[ctx]) |-> credit_one[ctx] && !credit_two[ctx]);
    a_release_after_pick :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (release_word && release_ctx == CTX_W'(ctx)) |-> unreleased_r[ctx] != '0);
    a_release_every_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_idle[ctx] |-> unreleased_r[ctx] == '0);
    a_words_used_within_reserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        words_written_r[ctx] <= words_rsv_r[ctx]);
    a_ready_within_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r[ctx] <= words_written_r[ctx]);
    a_reserve_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(held_rsv_r[ctx]) <= 32'(i_egr_rsv[ctx]));
    a_ceiling_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(held_shared_r[ctx]) <= 32'(i_egr_ceil[ctx]));
  end

  a_reserve_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reserve |-> i_rsv_words != '0 && 6'(i_rsv_words) <= avail_r[rsv_ctx]);
  a_reserve_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsv |=> !i_rsv ##1 !i_rsv ##1 !i_rsv);
  a_alloc_done_before_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserve |-> !alloc);
  a_alloc_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> pool_valid);
  // Reserves change only while their contexts are disabled, and the shared
  // total follows one cycle later, so the check skips that cycle.
  logic [RSV_SUM_W-1:0] rsv_sum_q;
  logic [          7:0] egr_rsv_q [NUM_CTX];

  always_ff @(posedge i_clk) begin
    rsv_sum_q <= rsv_sum;
    egr_rsv_q <= i_egr_rsv;
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_reserve_check
    a_reserve_changes_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_egr_rsv[ctx] != egr_rsv_q[ctx] |->
        held_rsv_r[ctx] == '0 && held_shared_r[ctx] == '0 && words_rsv_r[ctx] == '0);
  end

  a_pool_covers_entitlement :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsv_sum == rsv_sum_q |-> 32'(pool_free_count) >= 32'(alloc_left_r) + 32'(rsv_pages_open) + 32'(shared_free));
  a_reserves_fit_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsv_sum <= RSV_SUM_W'(EGR_PAGES));
  a_write_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> wr_slot_r[wr_ctx] != PAGE_END);
  a_pick_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick |-> rd_slot_r[pick_ctx] != PAGE_END);
  a_ram_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write && pick));
  a_write_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> !odd_r);
  a_read_odd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> odd_r);
  a_no_lab_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_lab_valid);
`endif

endmodule
