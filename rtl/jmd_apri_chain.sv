// Page chains of the a priori buffer, with a writer and a reader per context.
//
// The writer takes a new page from the shared pool when a beat finds its page
// full. The reader keeps a byte position that each vector moves on, and a page
// is freed once the reader has passed its last byte. A reader at the end of
// the writer's page waits there for the writer's next page.
module jmd_apri_chain
  import jmd_pkg::*;
#(
    localparam int WORD_BITS = 2 * LLR_DATA_W,
    localparam int BEAT_W = $clog2(2 * APR_PAGE_WORDS),
    localparam int OFFSET_W = $clog2(APR_PAGE_WORDS * WORD_BITS / 8),
    localparam int WORD_W = $clog2(APR_PAGE_WORDS),
    localparam int BYTES_W = $clog2(LLR_PER_VEC + 1)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // stored beats
    input  logic                           i_store,
    input  logic [              CTX_W-1:0] i_store_ctx,
    output logic [         APR_PAGE_W-1:0] o_store_page,
    output logic [             BEAT_W-1:0] o_store_beat,
    // read-out of one vector
    input  logic                           i_read,
    input  logic [              CTX_W-1:0] i_read_ctx,
    input  logic [            BYTES_W-1:0] i_read_bytes,
    input  logic                           i_read_round,
    output logic [         APR_PAGE_W-1:0] o_read_page,
    output logic [           OFFSET_W-1:0] o_read_offset,
    output logic [         APR_PAGE_W-1:0] o_read_link,
    // is this word the one in the context's pairing register
    input  logic [              CTX_W-1:0] i_look_ctx,
    input  logic [         APR_PAGE_W-1:0] i_look_page,
    input  logic [             WORD_W-1:0] i_look_word,
    output logic                           o_look_held,
    // frees
    output logic                           o_page_free,
    output logic [              CTX_W-1:0] o_page_free_ctx,
    output logic [         APR_PAGE_W-1:0] o_page_free_page,
    output logic [$clog2(APR_PAGES+1)-1:0] o_free_count,
    // contexts
    input  logic [            NUM_CTX-1:0] i_ctx_flush,
    output logic [            NUM_CTX-1:0] o_busy
);

  localparam int PAGE_W = APR_PAGE_W;
  localparam int POS_W = OFFSET_W + 1;
  localparam int FILL_W = BEAT_W + 1;
  localparam int BEAT_BYTES = LLR_PER_BEAT;
  localparam logic [FILL_W-1:0] PAGE_FULL = FILL_W'(2 * APR_PAGE_WORDS);
  localparam logic [POS_W-1:0] PAGE_END = POS_W'(APR_PAGE_WORDS * WORD_BITS / 8);
  // The read-out reads a page up to four cycles after the vector has moved
  // the reader past it, and the pool can hand the page out again in the
  // cycle after its free, so the free waits that long
  localparam int FREE_DELAY = 4;

  logic                  pool_valid;
  logic [    PAGE_W-1:0] pool_page;
  logic                  alloc;
  logic                  pool_flush;
  logic [     CTX_W-1:0] pool_flush_ctx;
  logic [   NUM_CTX-1:0] flush_wait_r;
  logic [   NUM_CTX-1:0] flush_all;

  logic [    PAGE_W-1:0] link_r         [ APR_PAGES];
  logic [   NUM_CTX-1:0] wr_valid_r;
  logic [    PAGE_W-1:0] wr_page_r      [   NUM_CTX];
  logic [    FILL_W-1:0] wr_fill_r      [   NUM_CTX];
  logic [    PAGE_W-1:0] rd_page_r      [   NUM_CTX];
  logic [     POS_W-1:0] rd_pos_r       [   NUM_CTX];
  logic [   NUM_CTX-1:0] wr_valid_nxt;
  logic [    PAGE_W-1:0] wr_page_nxt    [   NUM_CTX];
  logic [    FILL_W-1:0] wr_fill_nxt    [   NUM_CTX];
  logic [    PAGE_W-1:0] rd_page_nxt    [   NUM_CTX];
  logic [     POS_W-1:0] rd_pos_nxt     [   NUM_CTX];

  logic [     POS_W-1:0] read_end;
  logic [     POS_W-1:0] read_next;
  logic                  read_cross;
  logic                  read_moved;

  logic [FREE_DELAY-1:0] free_valid_r;
  logic [     CTX_W-1:0] free_ctx_r     [FREE_DELAY];
  logic [    PAGE_W-1:0] free_page_r    [FREE_DELAY];

  // Pool flushes, one context per cycle, with the context busy until then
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

  assign o_busy = flush_wait_r;

  jmd_page_pool #(
      .PAGES     (APR_PAGES),
      .OWNERS    (NUM_CTX),
      .FREE_PORTS(1)
  ) u_pool (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_alloc_valid(pool_valid),
      .o_alloc_page (pool_page),
      .i_alloc      (alloc),
      .i_alloc_owner(i_store_ctx),
      .i_free       (o_page_free),
      .i_free_page  ('{o_page_free_page}),
      .i_flush      (pool_flush),
      .i_flush_owner(pool_flush_ctx),
      .o_free_count (o_free_count)
  );

  // Writer
  assign alloc = i_store && !i_ctx_flush[i_store_ctx] &&
      (!wr_valid_r[i_store_ctx] || wr_fill_r[i_store_ctx] == PAGE_FULL);
  assign o_store_page = alloc ? pool_page : wr_page_r[i_store_ctx];
  assign o_store_beat = alloc ? '0 : wr_fill_r[i_store_ctx][BEAT_W-1:0];

  // Reader
  assign o_read_page = rd_page_r[i_read_ctx];
  assign o_read_offset = rd_pos_r[i_read_ctx][OFFSET_W-1:0];
  assign o_read_link = link_r[rd_page_r[i_read_ctx]];

  always_comb begin
    read_end = rd_pos_r[i_read_ctx] + POS_W'(i_read_bytes);
    if (i_read_round) begin
      read_end = (read_end + POS_W'(BEAT_BYTES - 1)) & ~POS_W'(BEAT_BYTES - 1);
    end
  end

  assign read_cross = i_read && read_end >= PAGE_END;
  assign read_moved = wr_valid_r[i_read_ctx] && wr_page_r[i_read_ctx] != rd_page_r[i_read_ctx];
  assign read_next = read_end - PAGE_END;

  // Held half word
  assign o_look_held = wr_valid_r[i_look_ctx] && wr_fill_r[i_look_ctx][0] &&
      wr_page_r[i_look_ctx] == i_look_page && wr_fill_r[i_look_ctx][BEAT_W-1:1] == i_look_word;

  // Pointer updates
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      logic read_here;
      logic store_here;
      logic alloc_here;
      read_here = i_read && i_read_ctx == CTX_W'(ctx);
      store_here = i_store && i_store_ctx == CTX_W'(ctx);
      alloc_here = alloc && i_store_ctx == CTX_W'(ctx);

      wr_valid_nxt[ctx] = wr_valid_r[ctx];
      wr_page_nxt[ctx] = wr_page_r[ctx];
      wr_fill_nxt[ctx] = wr_fill_r[ctx];
      rd_page_nxt[ctx] = rd_page_r[ctx];
      rd_pos_nxt[ctx] = rd_pos_r[ctx];

      if (read_here) begin
        if (!read_cross) begin
          rd_pos_nxt[ctx] = read_end;
        end else if (read_moved) begin
          rd_page_nxt[ctx] = o_read_link;
          rd_pos_nxt[ctx]  = read_next;
        end else begin
          rd_pos_nxt[ctx]   = PAGE_END;
          wr_valid_nxt[ctx] = 1'b0;
        end
      end

      if (alloc_here) begin
        wr_valid_nxt[ctx] = 1'b1;
        wr_page_nxt[ctx]  = pool_page;
        wr_fill_nxt[ctx]  = FILL_W'(1);
        if (rd_pos_nxt[ctx] == PAGE_END) begin
          rd_page_nxt[ctx] = pool_page;
          rd_pos_nxt[ctx]  = '0;
        end
      end else if (store_here) begin
        wr_fill_nxt[ctx] = wr_fill_r[ctx] + 1'b1;
      end

      if (i_ctx_flush[ctx]) begin
        wr_valid_nxt[ctx] = 1'b0;
        wr_fill_nxt[ctx]  = PAGE_FULL;
        rd_pos_nxt[ctx]   = PAGE_END;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= '0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        wr_page_r[ctx] <= '0;
        wr_fill_r[ctx] <= PAGE_FULL;
        rd_page_r[ctx] <= '0;
        rd_pos_r[ctx]  <= PAGE_END;
      end
    end else begin
      wr_valid_r <= wr_valid_nxt;
      wr_page_r  <= wr_page_nxt;
      wr_fill_r  <= wr_fill_nxt;
      rd_page_r  <= rd_page_nxt;
      rd_pos_r   <= rd_pos_nxt;
    end
  end

  // Links are written as the writer leaves a page
  always_ff @(posedge i_clk) begin
    if (alloc && wr_valid_r[i_store_ctx]) begin
      link_r[wr_page_r[i_store_ctx]] <= pool_page;
    end
  end

  // Frees wait for the read-out, and a flush of the context cancels them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= '0;
    end else begin
      free_valid_r[0] <= read_cross && !i_ctx_flush[i_read_ctx];
      for (int stage = 1; stage < FREE_DELAY; stage++) begin
        free_valid_r[stage] <= free_valid_r[stage-1] && !i_ctx_flush[free_ctx_r[stage-1]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    free_ctx_r[0]  <= i_read_ctx;
    free_page_r[0] <= rd_page_r[i_read_ctx];
    for (int stage = 1; stage < FREE_DELAY; stage++) begin
      free_ctx_r[stage]  <= free_ctx_r[stage-1];
      free_page_r[stage] <= free_page_r[stage-1];
    end
  end

  assign o_page_free = free_valid_r[FREE_DELAY-1] && !i_ctx_flush[free_ctx_r[FREE_DELAY-1]];
  assign o_page_free_ctx = free_ctx_r[FREE_DELAY-1];
  assign o_page_free_page = free_page_r[FREE_DELAY-1];

`ifndef SYNTHESIS
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_check
    a_positions :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_fill_r[ctx] <= PAGE_FULL && rd_pos_r[ctx] <= PAGE_END);
    a_reader_follows_writer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_valid_r[ctx] == (rd_pos_r[ctx] != PAGE_END));
  end

  a_alloc_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> pool_valid);
  a_read_not_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_read && i_read_bytes != '0) |-> rd_pos_r[i_read_ctx] != PAGE_END);
  a_read_within_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (read_cross && !read_moved) |-> read_end == PAGE_END);
  a_free_not_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_page_free && pool_flush && o_page_free_ctx == pool_flush_ctx));
  a_flush_no_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(pool_flush && alloc && i_store_ctx == pool_flush_ctx));
`endif

endmodule
