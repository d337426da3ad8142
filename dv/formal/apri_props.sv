// Formal harness of the page ownership of jmd_apri_chain
module apri_props
  import jmd_pkg::*;
#(
    localparam int BYTES_W = $clog2(LLR_PER_VEC + 1),
    localparam int WORD_W  = $clog2(APR_PAGE_WORDS)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_store,
    input logic [     CTX_W-1:0] i_store_ctx,
    input logic                  i_read,
    input logic [     CTX_W-1:0] i_read_ctx,
    input logic [   BYTES_W-1:0] i_read_bytes,
    input logic                  i_read_round,
    input logic [     CTX_W-1:0] i_look_ctx,
    input logic [APR_PAGE_W-1:0] i_look_page,
    input logic [    WORD_W-1:0] i_look_word,
    input logic [   NUM_CTX-1:0] i_ctx_flush
);

  localparam int PAGES = APR_PAGES;
  localparam int PAGE_W = APR_PAGE_W;
  localparam int BEAT_W = $clog2(2 * APR_PAGE_WORDS);
  localparam int OFFSET_W = $clog2(APR_PAGE_WORDS * 2 * LLR_DATA_W / 8);
  localparam int COUNT_W = $clog2(PAGES + 1);
  localparam int BEAT_BYTES = LLR_PER_BEAT;
  // Bytes stored and not yet passed by the reader, at most the whole buffer
  localparam int UNREAD_W = $clog2(APR_WORDS * 2 * BEAT_BYTES + 1) + 1;
  localparam int FREE_DELAY = 4;
  localparam int ORDER_W = PAGE_W + 1;
  localparam int POS_W = OFFSET_W + 1;
  localparam int FILL_W = BEAT_W + 1;
  localparam int PAGE_BYTES = APR_PAGE_WORDS * 2 * BEAT_BYTES;
  localparam logic [POS_W-1:0] PAGE_END = POS_W'(PAGE_BYTES);
  localparam logic [FILL_W-1:0] PAGE_FULL = FILL_W'(2 * APR_PAGE_WORDS);

  // verilator lint_off PROCASSINIT
  logic                init_r = 1'b1;
  // verilator lint_on PROCASSINIT
  logic                unused;
  logic [  PAGE_W-1:0] store_page;
  logic [  BEAT_W-1:0] store_beat;
  logic [  PAGE_W-1:0] read_page;
  logic [OFFSET_W-1:0] read_offset;
  logic [  PAGE_W-1:0] read_link;
  logic                look_held;
  logic                free;
  logic [   CTX_W-1:0] free_ctx;
  logic [  PAGE_W-1:0] free_page;
  logic [ COUNT_W-1:0] free_count;
  logic [ NUM_CTX-1:0] busy;

  logic                alloc;
  logic [  PAGE_W-1:0] alloc_page;
  logic                flush;
  logic [   CTX_W-1:0] flush_ctx;

  // Shadow of the pages the chains hold
  logic [   PAGES-1:0] held_r;
  logic [   CTX_W-1:0] owner_r       [                 PAGES];
  logic [ ORDER_W-1:0] seq_r         [                 PAGES];
  logic [  PAGE_W-1:0] place_page_r  [NUM_CTX * 2 ** ORDER_W];
  logic [   PAGES-1:0] in_flight;
  logic [   PAGES-1:0] mine;
  logic [ COUNT_W-1:0] pages_r       [               NUM_CTX];
  logic [ COUNT_W-1:0] owned_count   [               NUM_CTX];
  logic [        15:0] pages_total;
  logic [ NUM_CTX-1:0] free_pending;
  logic [ ORDER_W-1:0] first_seq     [               NUM_CTX];
  logic [ ORDER_W-1:0] length        [               NUM_CTX];

  logic [UNREAD_W-1:0] unread_r      [               NUM_CTX];
  logic [UNREAD_W-1:0] read_span;
  logic [         1:0] read_gap_r;

  jmd_apri_chain u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_store         (i_store),
      .i_store_ctx     (i_store_ctx),
      .o_store_page    (store_page),
      .o_store_beat    (store_beat),
      .i_read          (i_read),
      .i_read_ctx      (i_read_ctx),
      .i_read_bytes    (i_read_bytes),
      .i_read_round    (i_read_round),
      .o_read_page     (read_page),
      .o_read_offset   (read_offset),
      .o_read_link     (read_link),
      .i_look_ctx      (i_look_ctx),
      .i_look_page     (i_look_page),
      .i_look_word     (i_look_word),
      .o_look_held     (look_held),
      .o_page_free     (free),
      .o_page_free_ctx (free_ctx),
      .o_page_free_page(free_page),
      .o_free_count    (free_count),
      .i_ctx_flush     (i_ctx_flush),
      .o_busy          (busy)
  );

  assign unused = ^{store_page, store_beat, read_page, read_offset, read_link, look_held,
                    free_count, busy};

  assign alloc = u_dut.alloc;
  assign alloc_page = u_dut.pool_page;
  assign flush = u_dut.pool_flush;
  assign flush_ctx = u_dut.pool_flush_ctx;

  // Reset in the first cycle
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Bytes a read moves the reader by, with the rounding to the next beat
  always_comb begin
    logic [OFFSET_W:0] position;
    logic [OFFSET_W:0] moved;
    position = u_dut.rd_pos_r[i_read_ctx];
    moved = position + (OFFSET_W + 1)'(i_read_bytes);
    if (i_read_round) begin
      moved = (moved + (OFFSET_W + 1)'(BEAT_BYTES - 1)) & ~(OFFSET_W + 1)'(BEAT_BYTES - 1);
    end
    read_span = UNREAD_W'(moved - position);
  end

  // Stored bytes the reader has not passed, and the spacing of reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_gap_r <= 2'd3;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        unread_r[ctx] <= '0;
      end
    end else begin
      if (i_read) begin
        read_gap_r <= '0;
      end else if (read_gap_r != 2'd3) begin
        read_gap_r <= read_gap_r + 1'b1;
      end
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (i_ctx_flush[ctx]) begin
          unread_r[ctx] <= '0;
        end else begin
          unread_r[ctx] <= unread_r[ctx] +
              ((i_store && i_store_ctx == CTX_W'(ctx)) ? UNREAD_W'(BEAT_BYTES) : '0) -
              ((i_read && i_read_ctx == CTX_W'(ctx)) ? read_span : '0);
        end
      end
    end
  end

  // Users of the chains
  // m_read_stored: the scheduler issues a vector only once its bytes are
  // stored, and a block's last vector only once the block's last beat is,
  // so a read and its rounding stay within the stored bytes.
  // m_read_bytes: a vector has 1 to LLR_PER_VEC bytes, and reads are at
  // least four cycles apart.
  // m_waiting_quiet: a context stores nothing while its pool flush waits,
  // because the flush took its credits and it is enabled again only once its
  // busy flag has fallen.
  // m_alloc_offered stands for the credit accounting, which leaves a page in
  // the pool whenever one is taken (a_alloc_ready in simulation) and is not
  // proved here.
  always_comb begin
    if (i_rst_n) begin
      m_read_stored : assume (!i_read || read_span <= unread_r[i_read_ctx]);
      m_read_bytes :
      assume (!i_read || (i_read_bytes != '0 && int'(i_read_bytes) <= LLR_PER_VEC &&
                          read_gap_r == 2'd3));
      m_read_not_flushed : assume (!i_read || !i_ctx_flush[i_read_ctx]);
      m_store_not_flushed : assume (!i_store || !i_ctx_flush[i_store_ctx]);
      m_waiting_quiet : assume (!i_store || !u_dut.flush_wait_r[i_store_ctx]);
      m_alloc_offered : assume (!alloc || u_dut.pool_valid);
      m_ctx_range : assume (int'(i_store_ctx) < NUM_CTX && int'(i_read_ctx) < NUM_CTX);
    end
  end

  page_shadow #(
      .PAGES   (PAGES),
      .CONTEXTS(NUM_CTX)
  ) u_shadow (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc      (alloc),
      .i_alloc_page (alloc_page),
      .i_alloc_ctx  (i_store_ctx),
      .i_free       (free),
      .i_free_page  (free_page),
      .i_free_ctx   (free_ctx),
      .i_flush      (flush),
      .i_flush_ctx  (flush_ctx),
      .i_chain_valid(u_dut.wr_valid_r),
      .i_last_page  (u_dut.wr_page_r),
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

  // Properties: a page is handed out only when nobody holds it, and freed
  // only by the context that holds it, never twice
  always_comb begin
    if (i_rst_n) begin
      p_alloc_not_held : assert (!alloc || !held_r[alloc_page]);
      p_free_held : assert (!free || (held_r[free_page] && owner_r[free_page] == free_ctx));
      p_free_not_taken : assert (!(free && alloc && free_page == alloc_page));
      p_free_not_flushed : assert (!(free && flush && free_ctx == flush_ctx));
      p_flush_no_alloc : assert (!(flush && alloc && i_store_ctx == flush_ctx));
    end
  end

  // Reachability of the traffic the properties speak of, for the cover task
  always_comb begin
    if (i_rst_n) begin
      c_free_while_other_allocs : cover (free && alloc && free_ctx != i_store_ctx);
      c_read_into_next_page : cover (u_dut.read_cross && u_dut.read_moved);
      c_read_to_writer_end : cover (u_dut.read_cross && !u_dut.read_moved);
      c_flush_two_pages : cover (flush && pages_r[flush_ctx] >= COUNT_W'(2));
      c_half_pool_held : cover (pages_total >= 16'(PAGES / 2) && free);
    end
  end

  // Frees on their way
  always_comb begin
    in_flight = '0;
    free_pending = '0;
    for (int stage = 0; stage < FREE_DELAY; stage++) begin
      if (u_dut.free_valid_r[stage]) begin
        in_flight[u_dut.free_page_r[stage]]   = 1'b1;
        free_pending[u_dut.free_ctx_r[stage]] = 1'b1;
      end
    end
  end

  // Invariants for the induction
  for (genvar stage = 0; stage < FREE_DELAY; stage++) begin : g_stage
    always_comb begin
      if (i_rst_n) begin
        h_free_stage :
        assert (!u_dut.free_valid_r[stage] || (read_gap_r == 2'(stage) &&
            !u_dut.flush_wait_r[u_dut.free_ctx_r[stage]]));
        h_in_flight :
        assert (!u_dut.free_valid_r[stage] || (held_r[u_dut.free_page_r[stage]] &&
            owner_r[u_dut.free_page_r[stage]] == u_dut.free_ctx_r[stage]));
      end
    end
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
    logic                live;
    logic                waiting;
    logic [UNREAD_W+1:0] span;

    assign live = u_dut.wr_valid_r[ctx];
    assign waiting = u_dut.flush_wait_r[ctx];
    assign first_seq[ctx] = seq_r[u_dut.rd_page_r[ctx]];
    assign length[ctx] = seq_r[u_dut.wr_page_r[ctx]] - first_seq[ctx];
    assign span = (UNREAD_W + 2)'(length[ctx]) * (UNREAD_W + 2)'(PAGE_BYTES) +
        (UNREAD_W + 2)'(u_dut.wr_fill_r[ctx]) * (UNREAD_W + 2)'(BEAT_BYTES) -
        (UNREAD_W + 2)'(u_dut.rd_pos_r[ctx]);

    always_comb begin
      if (i_rst_n) begin
        h_live : assert (live == (u_dut.rd_pos_r[ctx] != PAGE_END));
        h_positions :
        assert (!live || (u_dut.wr_fill_r[ctx] != '0 && u_dut.wr_fill_r[ctx] <= PAGE_FULL &&
            u_dut.rd_pos_r[ctx] < PAGE_END));
        h_unread :
        assert (unread_r[ctx] <= UNREAD_W'(PAGES * PAGE_BYTES) &&
            (live ? (UNREAD_W + 2)'(unread_r[ctx]) == span : unread_r[ctx] == '0));
        h_ends :
        assert (!live || (mine[u_dut.rd_page_r[ctx]] && mine[u_dut.wr_page_r[ctx]] &&
            owner_r[u_dut.rd_page_r[ctx]] == CTX_W'(ctx) &&
            owner_r[u_dut.wr_page_r[ctx]] == CTX_W'(ctx)));
        h_waiting : assert (!waiting || (!live && unread_r[ctx] == '0 && !free_pending[ctx]));
        h_pages :
        assert (waiting || pages_r[ctx] ==
            (live ? COUNT_W'(length[ctx]) + 1'b1 : '0) + COUNT_W'(free_pending[ctx]));
        h_pool_pages : assert (u_dut.u_pool.owner_count_r[ctx] == pages_r[ctx]);
        h_owned : assert (pages_r[ctx] == owned_count[ctx]);
      end
    end
  end

  // Every page a context holds lies in its chain, is being freed, or waits
  // for the pool flush of the context
  for (genvar page = 0; page < PAGES; page++) begin : g_page
    logic [  CTX_W-1:0] ctx;
    logic [ORDER_W-1:0] place;
    logic [ PAGE_W-1:0] next;

    assign ctx   = owner_r[page];
    assign place = seq_r[page] - first_seq[ctx];
    assign next  = u_dut.link_r[page];

    always_comb begin
      if (i_rst_n) begin
        h_reachable :
        assert (!mine[page] || u_dut.flush_wait_r[ctx] || (u_dut.wr_valid_r[ctx] &&
            place <= length[ctx]));
        h_link :
        assert (!mine[page] || !u_dut.wr_valid_r[ctx] || place >= length[ctx] ||
            (held_r[next] && !in_flight[next] && owner_r[next] == ctx &&
             seq_r[next] == seq_r[page] + 1'b1));
        h_unique :
        assert (!mine[page] || u_dut.flush_wait_r[ctx] ||
            place_page_r[{ctx, seq_r[page]}] == PAGE_W'(page));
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

endmodule
