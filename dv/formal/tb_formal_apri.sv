// jmd_apri_chain under random beats, reads and flushes, checked by apri_sva
// and by the immediate assertions of the proof harness, invariants included,
// on a copy of the unit
module tb_formal_apri
  import jmd_pkg::*;
(
    input  logic i_clk,
    output int   o_freed,
    output int   o_moved,
    output int   o_caught_up,
    output int   o_flushed,
    output int   o_crowded,
    output int   o_empty
);

  localparam int BYTES_W = $clog2(LLR_PER_VEC + 1);
  localparam int WORD_W = $clog2(APR_PAGE_WORDS);
  localparam int BEAT_W = $clog2(2 * APR_PAGE_WORDS);
  localparam int FILL_W = BEAT_W + 1;
  localparam int OFFSET_W = $clog2(APR_PAGE_WORDS * 2 * LLR_DATA_W / 8);
  localparam int COUNT_W = $clog2(APR_PAGES + 1);
  localparam int BEAT_BYTES = LLR_PER_BEAT;
  localparam int PAGE_BEATS = 2 * APR_PAGE_WORDS;
  localparam int PAGE_BYTES = PAGE_BEATS * BEAT_BYTES;
  localparam logic [FILL_W-1:0] PAGE_FULL = FILL_W'(PAGE_BEATS);

  logic                  rst_n;

  // Stimulus
  logic                  store;
  logic [     CTX_W-1:0] store_ctx;
  logic                  read;
  logic [     CTX_W-1:0] read_ctx;
  logic [   BYTES_W-1:0] read_bytes;
  logic                  read_round;
  int                    read_span;
  logic [     CTX_W-1:0] look_ctx;
  logic [APR_PAGE_W-1:0] look_page;
  logic [    WORD_W-1:0] look_word;
  logic [   NUM_CTX-1:0] ctx_flush;

  // Unit outputs
  logic [APR_PAGE_W-1:0] store_page;
  logic [    BEAT_W-1:0] store_beat;
  logic [APR_PAGE_W-1:0] read_page;
  logic [  OFFSET_W-1:0] read_offset;
  logic [APR_PAGE_W-1:0] read_link;
  logic                  look_held;
  logic                  page_free;
  logic [     CTX_W-1:0] page_free_ctx;
  logic [APR_PAGE_W-1:0] page_free_page;
  logic [   COUNT_W-1:0] free_count;
  logic [   NUM_CTX-1:0] busy;
  logic                  unused;

  // Draws of the cycle
  logic                  store_try_r;
  logic [     CTX_W-1:0] store_first_r;
  logic                  read_try_r;
  int                    read_first_r;
  int                    read_bytes_r;
  logic                  read_whole_r;
  logic                  read_round_r;
  int                    store_percent_r;
  int                    read_percent_r;

  // Contexts as the bench sees them
  int                    unread_r       [NUM_CTX];
  int                    beat_offset_r  [NUM_CTX];
  int                    fill_r         [NUM_CTX];
  int                    limit_r        [NUM_CTX];
  int                    pause_r        [NUM_CTX];
  int                    read_gap_r;

  assign unused = ^{store_page, store_beat, read_page, read_offset, read_link, look_held};

  // The pool takes 4,096 beats to fill at the full build's sizes, far longer
  // than the usual spacing of resets, so this bench resets less often
  tb_formal_reset #(
      .PERIOD(20000)
  ) u_reset (
      .i_clk  (i_clk),
      .o_rst_n(rst_n)
  );

  jmd_apri_chain u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_store         (store),
      .i_store_ctx     (store_ctx),
      .o_store_page    (store_page),
      .o_store_beat    (store_beat),
      .i_read          (read),
      .i_read_ctx      (read_ctx),
      .i_read_bytes    (read_bytes),
      .i_read_round    (read_round),
      .o_read_page     (read_page),
      .o_read_offset   (read_offset),
      .o_read_link     (read_link),
      .i_look_ctx      (look_ctx),
      .i_look_page     (look_page),
      .i_look_word     (look_word),
      .o_look_held     (look_held),
      .o_page_free     (page_free),
      .o_page_free_ctx (page_free_ctx),
      .o_page_free_page(page_free_page),
      .o_free_count    (free_count),
      .i_ctx_flush     (ctx_flush),
      .o_busy          (busy)
  );

  apri_props u_props (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_store     (store),
      .i_store_ctx (store_ctx),
      .i_read      (read),
      .i_read_ctx  (read_ctx),
      .i_read_bytes(read_bytes),
      .i_read_round(read_round),
      .i_look_ctx  (look_ctx),
      .i_look_page (look_page),
      .i_look_word (look_word),
      .i_ctx_flush (ctx_flush)
  );

  apri_sva u_sva (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_alloc     (u_dut.alloc),
      .i_alloc_page(u_dut.pool_page),
      .i_alloc_ctx (store_ctx),
      .i_free      (page_free),
      .i_free_page (page_free_page),
      .i_free_ctx  (page_free_ctx),
      .i_flush     (u_dut.pool_flush),
      .i_flush_ctx (u_dut.pool_flush_ctx),
      .i_wr_valid  (u_dut.wr_valid_r),
      .i_wr_page   (u_dut.wr_page_r)
  );

  // Draws, made at the clock edge so that the legality checks below see
  // stable values for the whole cycle
  always @(posedge i_clk) begin
    store_try_r   <= $urandom_range(99) < store_percent_r;
    store_first_r <= CTX_W'($urandom_range(NUM_CTX - 1));
    read_try_r    <= $urandom_range(99) < read_percent_r;
    read_first_r  <= $urandom_range(NUM_CTX - 1);
    read_bytes_r  <= $urandom_range(LLR_PER_VEC, 1);
    read_whole_r  <= $urandom_range(3) == 0;
    read_round_r  <= $urandom_range(7) == 0;
    look_ctx      <= CTX_W'($urandom_range(NUM_CTX - 1));
    look_page     <= APR_PAGE_W'($urandom_range(APR_PAGES - 1));
    look_word     <= WORD_W'($urandom_range(APR_PAGE_WORDS - 1));
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ctx_flush[ctx] <= $urandom_range(19999) == 0;
    end
    if ($urandom_range(999) == 0) begin
      store_percent_r <= 10 * $urandom_range(10, 5);
      read_percent_r  <= 10 * $urandom_range(10, 1);
    end
  end

  // Beats, each to the first context from a random start that may store. A
  // context stores up to its limit of unread bytes, never while its pool
  // flush waits, and takes a new page only while the pool offers one, which
  // is what the credit unit of jmd_apri makes sure of. A paused context fills
  // its page and then stores nothing, so its reader can catch up with the
  // writer at a page end.
  always_comb begin
    logic [NUM_CTX-1:0] ready;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ready[ctx] = !ctx_flush[ctx] && !busy[ctx] && unread_r[ctx] < limit_r[ctx] &&
          (pause_r[ctx] == 0 || fill_r[ctx] != 0) &&
          ((u_dut.wr_valid_r[ctx] && u_dut.wr_fill_r[ctx] != PAGE_FULL) || u_dut.pool_valid);
    end

    store = 1'b0;
    store_ctx = '0;
    for (int step = 0; step < NUM_CTX; step++) begin
      if (!store && ready[(int'(store_first_r)+step)%NUM_CTX]) begin
        store = rst_n && store_try_r;
        store_ctx = CTX_W'((int'(store_first_r) + step) % NUM_CTX);
      end
    end
  end

  // Reads of 1 to LLR_PER_VEC stored bytes, four cycles apart, now and then
  // rounded up to the next beat as at the end of a block
  always_comb begin
    logic found;
    int   bytes;
    int   rounded;
    found    = 1'b0;
    read_ctx = '0;
    for (int step = 0; step < NUM_CTX; step++) begin
      if (!found && unread_r[(read_first_r+step)%NUM_CTX] > 0 &&
          !ctx_flush[(read_first_r+step)%NUM_CTX]) begin
        found    = 1'b1;
        read_ctx = CTX_W'((read_first_r + step) % NUM_CTX);
      end
    end

    bytes = read_whole_r ? LLR_PER_VEC : read_bytes_r;
    if (bytes > unread_r[read_ctx]) begin
      bytes = unread_r[read_ctx];
    end
    rounded = (beat_offset_r[read_ctx] + bytes + BEAT_BYTES - 1) / BEAT_BYTES * BEAT_BYTES -
        beat_offset_r[read_ctx];
    read_round = read_round_r && rounded <= unread_r[read_ctx];
    read_span = read_round ? rounded : bytes;
    read_bytes = BYTES_W'(bytes);
    read = rst_n && read_try_r && found && read_gap_r >= 3;
  end

  always @(posedge i_clk) begin
    if (!rst_n) begin
      read_gap_r <= 3;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        unread_r[ctx]      <= 0;
        beat_offset_r[ctx] <= 0;
        fill_r[ctx]        <= 0;
        pause_r[ctx]       <= 0;
      end
    end else begin
      read_gap_r <= read ? 0 : (read_gap_r < 3 ? read_gap_r + 1 : 3);
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        logic stored_here;
        logic read_here;
        stored_here = store && store_ctx == CTX_W'(ctx);
        read_here   = read && read_ctx == CTX_W'(ctx);
        if (ctx_flush[ctx]) begin
          unread_r[ctx]      <= 0;
          beat_offset_r[ctx] <= 0;
          fill_r[ctx]        <= 0;
        end else begin
          unread_r[ctx] <= unread_r[ctx] + (stored_here ? BEAT_BYTES : 0) -
              (read_here ? read_span : 0);
          if (stored_here) begin
            fill_r[ctx] <= (fill_r[ctx] + 1) % PAGE_BEATS;
          end
          if (read_here) begin
            beat_offset_r[ctx] <= (beat_offset_r[ctx] + read_span) % BEAT_BYTES;
          end
        end

        if (pause_r[ctx] > 0) begin
          pause_r[ctx] <= pause_r[ctx] - 1;
        end else if ($urandom_range(4999) == 0) begin
          pause_r[ctx] <= $urandom_range(4000, 500);
        end
        if ($urandom_range(1999) == 0) begin
          limit_r[ctx] <= PAGE_BYTES * $urandom_range(20, 1);
        end
      end
    end
  end

  // Coverage of the checks
  initial begin
    o_freed     = 0;
    o_moved     = 0;
    o_caught_up = 0;
    o_flushed   = 0;
    o_crowded   = 0;
    o_empty     = 0;
    store_percent_r = 100;
    read_percent_r  = 20;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      limit_r[ctx] = PAGE_BYTES * $urandom_range(20, 1);
    end
  end

  always @(posedge i_clk) begin
    if (rst_n && page_free && u_dut.alloc && page_free_ctx != store_ctx) begin
      o_freed <= o_freed + 1;
    end
    if (rst_n && u_dut.read_cross && u_dut.read_moved) begin
      o_moved <= o_moved + 1;
    end
    if (rst_n && u_dut.read_cross && !u_dut.read_moved) begin
      o_caught_up <= o_caught_up + 1;
    end
    if (rst_n && u_dut.pool_flush && u_sva.pages_r[u_dut.pool_flush_ctx] >= COUNT_W'(2)) begin
      o_flushed <= o_flushed + 1;
    end
    if (rst_n && page_free && u_sva.pages_total >= 16'(APR_PAGES / 2)) begin
      o_crowded <= o_crowded + 1;
    end
    if (rst_n && free_count == '0) begin
      o_empty <= o_empty + 1;
    end
  end

endmodule
