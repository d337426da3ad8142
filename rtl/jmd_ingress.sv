// Sample ingress with paged vector storage, group formation and group read-out.
//
// Each context's vectors form one stream over a chain of 16-word pages in the
// one-port sample RAM, which we write on even cycles and read on odd cycles.
// Groups close at 16 vectors or at the block end, and each closed group leaves
// its descriptor at the word of its first vector, so the head group of every
// context can be fetched into a register after each take. A full group joins
// the queue only when the context's next vector shows where its block ends.
// Pages return to the pool once every vector in them has been read.
module jmd_ingress
  import jmd_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_smp_tvalid,
    output logic                        o_smp_tready,
    input  logic       [SMP_DATA_W-1:0] i_smp_tdata,
    input  logic       [     CTX_W-1:0] i_smp_tdest,
    input  logic       [           1:0] i_smp_tuser,
    input  logic                        i_smp_tlast,
    output logic                        o_scr_valid,
    output logic       [     CTX_W-1:0] o_scr_ctx,
    output logic       [  CREDIT_W-1:0] o_scr_count,
    output logic                        o_scr_clear,
    output logic       [   NUM_CTX-1:0] o_grp_valid,
    output grp_desc_t                   o_grp_desc    [NUM_CTX],
    input  logic                        i_grp_take,
    input  logic       [     CTX_W-1:0] i_grp_take_ctx,
    input  logic                        i_rd_valid,
    input  vec_tag_t                    i_rd_tag,
    output logic                        o_vec_valid,
    output vec_tag_t                    o_vec_tag,
    output logic       [SMP_WORD_W-1:0] o_vec_data,
    input  ctx_state_e                  i_ctx_state   [NUM_CTX],
    input  logic       [   NUM_CTX-1:0] i_ctx_enable,
    input  logic       [   NUM_CTX-1:0] i_ctx_flush,
    output logic       [   NUM_CTX-1:0] o_ctx_busy,
    input  logic       [           7:0] i_smp_ceil    [NUM_CTX],
    output logic                        o_stat_drop,
    output logic                        o_stat_proto,
    output logic       [     CTX_W-1:0] o_stat_ctx
);

  localparam int PAGE_W = SMP_PAGE_W;
  localparam int SLOT_W = $clog2(SMP_PAGE_WORDS) + 1;
  localparam int OFFSET_W = SLOT_W - 1;
  localparam int ADDR_W = $clog2(SMP_WORDS);
  localparam int GROUPS_W = $clog2(SMP_WORDS + 1);
  localparam int DESC_W = $bits(grp_desc_t);
  localparam int READ_LATENCY = 4;
  localparam int FREE_DELAY = 3;
  localparam logic [SLOT_W-1:0] PAGE_END = SLOT_W'(SMP_PAGE_WORDS);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SMP_PAGE_WORDS - 1);

  // Even cycles write and odd cycles read
  logic                                odd_r;

  // Receiver and credits
  logic      [            NUM_CTX-1:0] credit_avail;
  logic                                consume;
  logic      [              CTX_W-1:0] consume_ctx;
  logic                                refund;
  logic      [              CTX_W-1:0] refund_ctx;
  logic                                held;
  logic      [              CTX_W-1:0] held_ctx;
  logic                                vec_valid;
  logic      [              CTX_W-1:0] vec_ctx;
  logic                                vec_stored;
  logic                                vec_last;
  logic      [         SMP_WORD_W-1:0] vec_data;
  logic                                page_free;
  logic      [              CTX_W-1:0] page_free_ctx;
  logic      [             PAGE_W-1:0] page_free_page;
  logic      [            NUM_CTX-1:0] credit_busy;

  // Page pool
  logic                                pool_valid;
  logic      [$clog2(SMP_PAGES+1)-1:0] pool_free_count;
  logic      [             PAGE_W-1:0] pool_page;
  logic      [            NUM_CTX-1:0] flush_wait_r;
  logic      [            NUM_CTX-1:0] flush_all;
  logic                                pool_flush;
  logic      [              CTX_W-1:0] pool_flush_ctx;

  // Per-context chain state
  logic      [             PAGE_W-1:0] link_r          [   SMP_PAGES];
  logic      [            NUM_CTX-1:0] wr_valid_r;
  logic      [             PAGE_W-1:0] wr_page_r       [     NUM_CTX];
  logic      [             SLOT_W-1:0] wr_slot_r       [     NUM_CTX];
  logic      [             PAGE_W-1:0] rd_page_r       [     NUM_CTX];
  logic      [             SLOT_W-1:0] rd_slot_r       [     NUM_CTX];
  logic      [             PAGE_W-1:0] grp_page_r      [     NUM_CTX];
  logic      [             SLOT_W-1:0] grp_slot_r      [     NUM_CTX];
  logic      [            NUM_CTX-1:0] wr_valid_nxt;
  logic      [             PAGE_W-1:0] wr_page_nxt     [     NUM_CTX];
  logic      [             SLOT_W-1:0] wr_slot_nxt     [     NUM_CTX];
  logic      [             PAGE_W-1:0] rd_page_nxt     [     NUM_CTX];
  logic      [             SLOT_W-1:0] rd_slot_nxt     [     NUM_CTX];
  logic      [             PAGE_W-1:0] grp_page_nxt    [     NUM_CTX];
  logic      [             SLOT_W-1:0] grp_slot_nxt    [     NUM_CTX];

  // Open groups
  logic      [          GRP_LEN_W-1:0] open_count_r    [     NUM_CTX];
  logic      [             ADDR_W-1:0] open_start_r    [     NUM_CTX];
  logic      [           GROUPS_W-1:0] closed_r        [     NUM_CTX];
  logic      [            NUM_CTX-1:0] empty_r;
  logic      [           GROUPS_W-1:0] ahead_r         [     NUM_CTX];
  logic      [            NUM_CTX-1:0] empty_head_r;

  // Head groups
  logic      [            NUM_CTX-1:0] head_valid_r;
  grp_desc_t                           head_desc_r     [     NUM_CTX];
  logic      [            NUM_CTX-1:0] urgent_r;

  // Write stage
  logic                                store;
  logic                                alloc;
  logic      [             PAGE_W-1:0] store_page;
  logic      [           OFFSET_W-1:0] store_offset;
  logic      [             ADDR_W-1:0] store_addr;
  logic                                full;
  logic                                full_release;
  logic                                opening;
  logic      [          GRP_LEN_W-1:0] group_len;
  logic                                close;
  logic                                close_store;
  logic                                close_drop;
  logic                                fill;
  logic                                empty_block;
  logic      [             ADDR_W-1:0] close_addr;
  grp_desc_t                           close_desc;
  logic                                write_now;
  logic                                store_wait_r;
  logic      [             ADDR_W-1:0] store_addr_r;
  logic                                close_wait_r;
  logic      [             ADDR_W-1:0] close_addr_r;
  grp_desc_t                           close_desc_r;
  logic      [              CTX_W-1:0] wait_ctx_r;
  logic                                sample_we;
  logic      [             ADDR_W-1:0] sample_waddr;
  logic                                desc_we;
  logic      [             ADDR_W-1:0] desc_waddr;
  grp_desc_t                           desc_wdata;
  logic      [              CTX_W-1:0] desc_wctx;

  // Read stage
  logic      [              CTX_W-1:0] rd_ctx;
  logic                                rd_cross;
  logic                                rd_moved;
  logic      [             PAGE_W-1:0] rd_link;
  logic                                read_wait_r;
  logic      [             ADDR_W-1:0] read_addr_r;
  logic                                sample_re;
  logic      [       READ_LATENCY-1:0] tag_valid_r;
  vec_tag_t                            tag_r           [READ_LATENCY];
  logic      [         FREE_DELAY-1:0] free_valid_r;
  logic      [              CTX_W-1:0] free_ctx_r      [  FREE_DELAY];
  logic      [             PAGE_W-1:0] free_page_r     [  FREE_DELAY];

  // Take and prefetch
  logic      [              CTX_W-1:0] take_ctx;
  logic      [          GRP_LEN_W-1:0] take_len;
  logic      [             SLOT_W+1:0] take_end;
  logic                                take_moved;
  logic      [             PAGE_W-1:0] take_link;
  logic      [            NUM_CTX-1:0] fetch_need;
  logic      [            NUM_CTX-1:0] fetch_urgent;
  logic      [            NUM_CTX-1:0] rr_grant;
  logic                                unused_rr_grant;
  logic                                rr_valid;
  logic      [              CTX_W-1:0] rr_idx;
  logic                                fetch;
  logic      [              CTX_W-1:0] fetch_ctx;
  logic                                fetch_r;
  logic      [              CTX_W-1:0] fetch_ctx_r;
  logic                                desc_en;
  logic      [             ADDR_W-1:0] desc_addr;
  logic      [             DESC_W-1:0] desc_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      odd_r <= 1'b0;
    end else begin
      odd_r <= !odd_r;
    end
  end

  assign o_smp_tready = i_rst_n;

  jmd_ingress_rx u_rx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_smp_tvalid  (i_smp_tvalid),
      .i_smp_tdata   (i_smp_tdata),
      .i_smp_tdest   (i_smp_tdest),
      .i_smp_tuser   (i_smp_tuser),
      .i_smp_tlast   (i_smp_tlast),
      .i_ctx_state   (i_ctx_state),
      .i_ctx_enable  (i_ctx_enable),
      .i_ctx_flush   (i_ctx_flush),
      .i_credit_avail(credit_avail),
      .o_consume     (consume),
      .o_consume_ctx (consume_ctx),
      .o_refund      (refund),
      .o_refund_ctx  (refund_ctx),
      .o_held        (held),
      .o_held_ctx    (held_ctx),
      .o_vec_valid   (vec_valid),
      .o_vec_ctx     (vec_ctx),
      .o_vec_stored  (vec_stored),
      .o_vec_last    (vec_last),
      .o_vec_data    (vec_data),
      .o_stat_drop   (o_stat_drop),
      .o_stat_proto  (o_stat_proto),
      .o_stat_ctx    (o_stat_ctx)
  );

  jmd_ingress_credit u_credit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ctx_state    (i_ctx_state),
      .i_ctx_enable   (i_ctx_enable),
      .i_ctx_flush    (i_ctx_flush),
      .i_smp_ceil     (i_smp_ceil),
      .i_consume      (consume),
      .i_consume_ctx  (consume_ctx),
      .i_refund       (refund),
      .i_refund_ctx   (refund_ctx),
      .i_held         (held),
      .i_held_ctx     (held_ctx),
      .i_page_free    (page_free),
      .i_page_free_ctx(page_free_ctx),
      .o_credit_avail (credit_avail),
      .o_scr_valid    (o_scr_valid),
      .o_scr_ctx      (o_scr_ctx),
      .o_scr_count    (o_scr_count),
      .o_scr_clear    (o_scr_clear),
      .o_busy         (credit_busy)
  );

  // Pool flushes, one context per cycle. A context waits here with its
  // busy flag up, so it cannot be enabled and allocate before its old pages
  // are gone.
  assign flush_all = flush_wait_r | i_ctx_flush;

  always_comb begin
    pool_flush     = 1'b0;
    pool_flush_ctx = '0;
    for (int ctx = NUM_CTX - 1; ctx >= 0; ctx--) begin
      if (flush_all[ctx]) begin
        pool_flush     = 1'b1;
        pool_flush_ctx = CTX_W'(ctx);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_wait_r <= '0;
    end else begin
      flush_wait_r <= flush_all & ~(NUM_CTX'(pool_flush) << pool_flush_ctx);
    end
  end

  jmd_page_pool #(
      .PAGES     (SMP_PAGES),
      .OWNERS    (NUM_CTX),
      .FREE_PORTS(1)
  ) u_pool (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_alloc_valid(pool_valid),
      .o_alloc_page (pool_page),
      .i_alloc      (alloc),
      .i_alloc_owner(vec_ctx),
      .i_free       (page_free),
      .i_free_page  ('{page_free_page}),
      .i_flush      (pool_flush),
      .i_flush_owner(pool_flush_ctx),
      .o_free_count (pool_free_count)
  );

  // Write stage
  assign store = vec_valid && vec_stored && !i_ctx_flush[vec_ctx];
  assign alloc = store && (!wr_valid_r[vec_ctx] || wr_slot_r[vec_ctx] == PAGE_END);
  assign store_page = alloc ? pool_page : wr_page_r[vec_ctx];
  assign store_offset = alloc ? '0 : wr_slot_r[vec_ctx][OFFSET_W-1:0];
  assign store_addr = {store_page, store_offset};

  // A group that fills without TLAST is written at once but stays open, because
  // the TLAST of a dropped vector may still end the block there. The next
  // stored vector releases it as it is, and a dropped TLAST rewrites it with
  // blk_last set.
  assign full = open_count_r[vec_ctx] == GRP_LEN_W'(GROUP_MAX);
  assign full_release = store && full;
  assign opening = store && (open_count_r[vec_ctx] == '0 || full);
  assign group_len = (full_release ? '0 : open_count_r[vec_ctx]) + GRP_LEN_W'(store);
  assign close_store = store && (group_len == GRP_LEN_W'(GROUP_MAX) || vec_last);
  assign close_drop = vec_valid && !vec_stored && vec_last && !i_ctx_flush[vec_ctx] &&
      open_count_r[vec_ctx] != '0;
  assign close = close_store || close_drop;
  assign fill = close_store && !vec_last;
  assign close_addr = opening ? store_addr : open_start_r[vec_ctx];
  assign close_desc = '{len: group_len, blk_last: vec_last};

  // A block whose every vector was dropped can never match its descriptor
  assign empty_block = vec_valid && !vec_stored && vec_last && !i_ctx_flush[vec_ctx] &&
      open_count_r[vec_ctx] == '0;

  // A vector that completes on an odd cycle is written in the next one.
  // The receiver holds its word for two cycles, which covers the wait.
  assign write_now = !odd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_wait_r <= 1'b0;
      close_wait_r <= 1'b0;
    end else begin
      store_wait_r <= store && !write_now;
      close_wait_r <= close && !write_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (vec_valid) begin
      store_addr_r <= store_addr;
      close_addr_r <= close_addr;
      close_desc_r <= close_desc;
      wait_ctx_r   <= vec_ctx;
    end
  end

  assign sample_we = (store && write_now) || (store_wait_r && !i_ctx_flush[wait_ctx_r]);
  assign sample_waddr = store_wait_r ? store_addr_r : store_addr;
  assign desc_we = (close && write_now) || (close_wait_r && !i_ctx_flush[wait_ctx_r]);
  assign desc_waddr = close_wait_r ? close_addr_r : close_addr;
  assign desc_wdata = close_wait_r ? close_desc_r : close_desc;
  assign desc_wctx = close_wait_r ? wait_ctx_r : vec_ctx;

  // Read stage
  assign rd_ctx = i_rd_tag.ctx;
  assign rd_cross = i_rd_valid && rd_slot_r[rd_ctx] == LAST_SLOT;
  assign rd_moved = wr_valid_r[rd_ctx] && wr_page_r[rd_ctx] != rd_page_r[rd_ctx];
  assign rd_link = link_r[rd_page_r[rd_ctx]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_wait_r <= 1'b0;
    end else if (i_rd_valid) begin
      read_wait_r <= 1'b1;
    end else if (odd_r) begin
      read_wait_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      read_addr_r <= {rd_page_r[rd_ctx], rd_slot_r[rd_ctx][OFFSET_W-1:0]};
    end
  end

  assign sample_re = read_wait_r && odd_r;

  jmd_ram_sp #(
      .DEPTH(SMP_WORDS),
      .WIDTH(SMP_WORD_W)
  ) u_sample_ram (
      .i_clk  (i_clk),
      .i_en   (sample_we || sample_re),
      .i_we   (sample_we),
      .i_addr (sample_we ? sample_waddr : read_addr_r),
      .i_wdata(vec_data),
      .o_rdata(o_vec_data)
  );

  // Tags ride alongside the RAM read, which holds its data until the next read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[READ_LATENCY-2:0], i_rd_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0] <= i_rd_tag;
    for (int stage = 1; stage < READ_LATENCY; stage++) begin
      tag_r[stage] <= tag_r[stage-1];
    end
  end

  assign o_vec_valid = tag_valid_r[READ_LATENCY-1];
  assign o_vec_tag   = tag_r[READ_LATENCY-1];

  // A page is freed a few cycles after its last vector is requested, once
  // the RAM read is past. A flush of the context cancels the free.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= '0;
    end else begin
      free_valid_r[0] <= rd_cross && !i_ctx_flush[rd_ctx];
      for (int stage = 1; stage < FREE_DELAY; stage++) begin
        free_valid_r[stage] <= free_valid_r[stage-1] && !i_ctx_flush[free_ctx_r[stage-1]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    free_ctx_r[0]  <= rd_ctx;
    free_page_r[0] <= rd_page_r[rd_ctx];
    for (int stage = 1; stage < FREE_DELAY; stage++) begin
      free_ctx_r[stage]  <= free_ctx_r[stage-1];
      free_page_r[stage] <= free_page_r[stage-1];
    end
  end

  assign page_free = free_valid_r[FREE_DELAY-1] && !i_ctx_flush[free_ctx_r[FREE_DELAY-1]];
  assign page_free_ctx = free_ctx_r[FREE_DELAY-1];
  assign page_free_page = free_page_r[FREE_DELAY-1];

  // Group pointer moves past a taken group
  assign take_ctx = i_grp_take_ctx;
  assign take_len = head_desc_r[take_ctx].len;
  assign take_end = (SLOT_W + 2)'(grp_slot_r[take_ctx]) + (SLOT_W + 2)'(take_len);
  assign take_moved = wr_valid_r[take_ctx] && wr_page_r[take_ctx] != grp_page_r[take_ctx];
  assign take_link = link_r[grp_page_r[take_ctx]];

  // Pointer updates. A pointer that reaches the end of the writer's page
  // waits at slot 16 and moves to the next page when the writer takes it.
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      logic store_here;
      logic alloc_here;
      logic read_here;
      logic take_here;

      store_here = store && vec_ctx == CTX_W'(ctx);
      alloc_here = alloc && vec_ctx == CTX_W'(ctx);
      read_here = i_rd_valid && rd_ctx == CTX_W'(ctx);
      take_here = i_grp_take && take_ctx == CTX_W'(ctx);

      wr_valid_nxt[ctx] = wr_valid_r[ctx];
      wr_page_nxt[ctx] = wr_page_r[ctx];
      wr_slot_nxt[ctx] = wr_slot_r[ctx];
      rd_page_nxt[ctx] = rd_page_r[ctx];
      rd_slot_nxt[ctx] = rd_slot_r[ctx];
      grp_page_nxt[ctx] = grp_page_r[ctx];
      grp_slot_nxt[ctx] = grp_slot_r[ctx];

      // Reader
      if (read_here) begin
        if (!rd_cross) begin
          rd_slot_nxt[ctx] = rd_slot_r[ctx] + 1'b1;
        end else if (rd_moved) begin
          rd_page_nxt[ctx] = rd_link;
          rd_slot_nxt[ctx] = '0;
        end else begin
          rd_slot_nxt[ctx]  = PAGE_END;
          wr_valid_nxt[ctx] = 1'b0;
        end
      end

      // Group pointer
      if (take_here) begin
        if (take_end < (SLOT_W + 2)'(SMP_PAGE_WORDS)) begin
          grp_slot_nxt[ctx] = SLOT_W'(take_end);
        end else if (take_moved) begin
          grp_page_nxt[ctx] = take_link;
          grp_slot_nxt[ctx] = SLOT_W'(take_end - (SLOT_W + 2)'(SMP_PAGE_WORDS));
        end else begin
          grp_slot_nxt[ctx] = PAGE_END;
        end
      end

      // Writer
      if (alloc_here) begin
        wr_valid_nxt[ctx] = 1'b1;
        wr_page_nxt[ctx]  = pool_page;
        wr_slot_nxt[ctx]  = SLOT_W'(1);
        if (rd_slot_nxt[ctx] == PAGE_END) begin
          rd_page_nxt[ctx] = pool_page;
          rd_slot_nxt[ctx] = '0;
        end
        if (grp_slot_nxt[ctx] == PAGE_END) begin
          grp_page_nxt[ctx] = pool_page;
          grp_slot_nxt[ctx] = '0;
        end
      end else if (store_here) begin
        wr_slot_nxt[ctx] = wr_slot_r[ctx] + 1'b1;
      end

      if (i_ctx_flush[ctx]) begin
        wr_valid_nxt[ctx] = 1'b0;
        wr_slot_nxt[ctx]  = PAGE_END;
        rd_slot_nxt[ctx]  = PAGE_END;
        grp_slot_nxt[ctx] = PAGE_END;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= '0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        wr_page_r[ctx]  <= '0;
        wr_slot_r[ctx]  <= PAGE_END;
        rd_page_r[ctx]  <= '0;
        rd_slot_r[ctx]  <= PAGE_END;
        grp_page_r[ctx] <= '0;
        grp_slot_r[ctx] <= PAGE_END;
      end
    end else begin
      wr_valid_r <= wr_valid_nxt;
      wr_page_r  <= wr_page_nxt;
      wr_slot_r  <= wr_slot_nxt;
      rd_page_r  <= rd_page_nxt;
      rd_slot_r  <= rd_slot_nxt;
      grp_page_r <= grp_page_nxt;
      grp_slot_r <= grp_slot_nxt;
    end
  end

  // Links are written as the writer leaves a page. A stale link of a freed
  // page is never read, because a pointer follows a link only after the
  // writer has moved past that page.
  always_ff @(posedge i_clk) begin
    if (alloc && wr_valid_r[vec_ctx]) begin
      link_r[wr_page_r[vec_ctx]] <= pool_page;
    end
  end

  // Group formation. A group counts as closed once its descriptor is written
  // with blk_last, or when a full group is released.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      empty_r      <= '0;
      empty_head_r <= '0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        open_count_r[ctx] <= '0;
        open_start_r[ctx] <= '0;
        closed_r[ctx]     <= '0;
        ahead_r[ctx]      <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        logic here;
        logic last_here;
        logic take_here;
        logic [GROUPS_W-1:0] closed_nxt;
        logic empty_nxt;
        logic [GROUPS_W-1:0] ahead_nxt;
        here = vec_valid && vec_ctx == CTX_W'(ctx);
        last_here = desc_we && desc_wctx == CTX_W'(ctx) && desc_wdata.blk_last;
        take_here = i_grp_take && take_ctx == CTX_W'(ctx);

        // A released full group and a one-vector block behind it count together
        closed_nxt = closed_r[ctx] + GROUPS_W'(last_here) + GROUPS_W'(here && full_release) -
            GROUPS_W'(take_here);

        // Empty block, queued behind the groups closed so far
        empty_nxt = empty_r[ctx];
        ahead_nxt = ahead_r[ctx];
        if (here && empty_block && !empty_r[ctx]) begin
          empty_nxt = 1'b1;
          ahead_nxt = closed_nxt;
        end else if (empty_r[ctx] && take_here && ahead_r[ctx] != '0) begin
          ahead_nxt = ahead_r[ctx] - 1'b1;
        end

        if (i_ctx_flush[ctx] || i_ctx_enable[ctx]) begin
          open_count_r[ctx] <= '0;
          closed_r[ctx]     <= '0;
          empty_r[ctx]      <= 1'b0;
          empty_head_r[ctx] <= 1'b0;
        end else begin
          if (here) begin
            if (close && !fill) begin
              open_count_r[ctx] <= '0;
            end else if (store) begin
              open_count_r[ctx] <= group_len;
            end
            if (opening) begin
              open_start_r[ctx] <= store_addr;
            end
          end
          closed_r[ctx]     <= closed_nxt;
          empty_r[ctx]      <= empty_nxt;
          ahead_r[ctx]      <= ahead_nxt;
          empty_head_r[ctx] <= empty_nxt && ahead_nxt == '0;
        end
      end
    end
  end

  // Head prefetch on odd cycles, a context that was just taken first
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      fetch_need[ctx] = !head_valid_r[ctx] && closed_r[ctx] != '0 && !i_ctx_flush[ctx];
    end
  end

  assign fetch_urgent = fetch_need & urgent_r;

  jmd_rr_arb #(
      .N(NUM_CTX)
  ) u_fetch_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (fetch_need),
      .i_advance    (odd_r && fetch_urgent == '0),
      .o_grant      (rr_grant),
      .o_grant_idx  (rr_idx),
      .o_grant_valid(rr_valid)
  );

  always_comb begin
    fetch_ctx = rr_idx;
    for (int ctx = NUM_CTX - 1; ctx >= 0; ctx--) begin
      if (fetch_urgent[ctx]) begin
        fetch_ctx = CTX_W'(ctx);
      end
    end
  end

  assign unused_rr_grant = ^rr_grant;
  assign fetch = odd_r && rr_valid;
  assign desc_en = desc_we || fetch;
  assign desc_addr = desc_we ? desc_waddr : {grp_page_r[fetch_ctx],
                                             grp_slot_r[fetch_ctx][OFFSET_W-1:0]};

  jmd_ram_sp #(
      .DEPTH(SMP_WORDS),
      .WIDTH(DESC_W)
  ) u_desc_ram (
      .i_clk  (i_clk),
      .i_en   (desc_en),
      .i_we   (desc_we),
      .i_addr (desc_addr),
      .i_wdata(desc_wdata),
      .o_rdata(desc_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_r <= 1'b0;
    end else begin
      fetch_r <= fetch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch) begin
      fetch_ctx_r <= fetch_ctx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= '0;
      urgent_r     <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (i_ctx_flush[ctx] || (i_grp_take && take_ctx == CTX_W'(ctx))) begin
          head_valid_r[ctx] <= 1'b0;
        end else if (fetch_r && fetch_ctx_r == CTX_W'(ctx)) begin
          head_valid_r[ctx] <= 1'b1;
        end
        // Priority lasts only until the refill, or ends at once when no
        // closed group is waiting, so an old take never outranks a new one
        if (i_grp_take && take_ctx == CTX_W'(ctx)) begin
          urgent_r[ctx] <= 1'b1;
        end else if (!fetch_need[ctx] || (fetch && fetch_ctx == CTX_W'(ctx))) begin
          urgent_r[ctx] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_r) begin
      head_desc_r[fetch_ctx_r] <= desc_rdata;
    end
  end

  // An empty block at the head shows as a group of length 0 with blk_last
  // set, which the scheduler never takes and faults with LEN_ERR.
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      o_grp_desc[ctx] = empty_head_r[ctx] ? '{len: '0, blk_last: 1'b1} : head_desc_r[ctx];
    end
  end

  assign o_grp_valid = head_valid_r | empty_head_r;
  assign o_ctx_busy  = credit_busy | flush_wait_r;

`ifndef SYNTHESIS
  localparam int HELD_W = $clog2(SMP_WORDS + 1) + 1;
  localparam int SPACE_W = HELD_W + 1;

  logic [HELD_W-1:0] held_slots_r[NUM_CTX];
  logic [HELD_W-1:0] taken_left_r[NUM_CTX];

  // Model of the space each context uses, for the invariants below
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        held_slots_r[ctx] <= '0;
        taken_left_r[ctx] <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (i_ctx_flush[ctx]) begin
          held_slots_r[ctx] <= '0;
          taken_left_r[ctx] <= '0;
        end else begin
          held_slots_r[ctx] <= held_slots_r[ctx] +
              HELD_W'(store && vec_ctx == CTX_W'(ctx)) -
              ((page_free && page_free_ctx == CTX_W'(ctx)) ? HELD_W'(SMP_PAGE_WORDS) : '0);
          taken_left_r[ctx] <= taken_left_r[ctx] +
              ((i_grp_take && take_ctx == CTX_W'(ctx)) ? HELD_W'(take_len) : '0) -
              HELD_W'(i_rd_valid && rd_ctx == CTX_W'(ctx));
        end
      end
    end
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_check
    a_space_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        SPACE_W'(u_credit.unspent_r[ctx]) + SPACE_W'(held_slots_r[ctx]) <=
        SPACE_W'(SMP_PAGE_WORDS) * (SPACE_W'(SMP_RSV_PAGES) + SPACE_W'(u_credit.shared_r[ctx])));
    a_read_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_rd_valid && rd_ctx == CTX_W'(ctx)) |->
        (taken_left_r[ctx] != '0 || (i_grp_take && take_ctx == CTX_W'(ctx))));
    a_pointers_in_page :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_slot_r[ctx] <= PAGE_END && rd_slot_r[ctx] <= PAGE_END && grp_slot_r[ctx] <= PAGE_END);
    a_group_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        open_count_r[ctx] <= GRP_LEN_W'(GROUP_MAX));
    a_empty_behind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        empty_r[ctx] |-> ahead_r[ctx] <= closed_r[ctx]);
  end

  a_pool_covers_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_wait_r == '0 |-> 32'(pool_free_count) + 32'(u_credit.shared_used) >= 32'(SMP_PAGES - NUM_CTX * SMP_RSV_PAGES));
  a_tready :
  assert property (@(posedge i_clk) i_rst_n |-> o_smp_tready);
  a_ram_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sample_we && sample_re));
  a_write_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sample_we |-> !odd_r);
  a_desc_write_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_we |-> !odd_r);
  a_alloc_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> pool_valid);
  a_read_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |=> !i_rd_valid ##1 !i_rd_valid ##1 !i_rd_valid);
  a_read_not_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> rd_slot_r[rd_ctx] != PAGE_END);
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grp_take |-> head_valid_r[take_ctx]);
  a_take_end_reachable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_grp_take && !take_moved) |-> take_end <= (SLOT_W + 2)'(SMP_PAGE_WORDS));
  a_fetch_resolved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch |-> grp_slot_r[fetch_ctx] != PAGE_END);
  a_only_full_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (desc_we && !desc_wdata.blk_last) |-> desc_wdata.len == GRP_LEN_W'(GROUP_MAX));
  a_empty_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grp_take |-> !empty_head_r[take_ctx]);
  a_stat_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_stat_drop && o_stat_proto));
`endif

endmodule
