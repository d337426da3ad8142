// Concurrent assertions of the jmd_ingress page formal properties
module ingress_sva
  import jmd_pkg::*;
#(
    localparam int PAGES      = SMP_PAGES,
    localparam int PAGE_W     = SMP_PAGE_W,
    localparam int FREE_DELAY = 3
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    // pool traffic
    input logic                  i_alloc,
    input logic [    PAGE_W-1:0] i_alloc_page,
    input logic [     CTX_W-1:0] i_alloc_ctx,
    input logic                  i_free,
    input logic [    PAGE_W-1:0] i_free_page,
    input logic [     CTX_W-1:0] i_free_ctx,
    input logic                  i_flush,
    input logic [     CTX_W-1:0] i_flush_ctx,
    // stores, reads and flushes of the contexts
    input logic                  i_store,
    input logic [     CTX_W-1:0] i_store_ctx,
    input logic                  i_read,
    input logic [     CTX_W-1:0] i_read_ctx,
    input logic [   NUM_CTX-1:0] i_ctx_flush,
    // unit internals
    input logic [   NUM_CTX-1:0] i_flush_wait,
    input logic [FREE_DELAY-1:0] i_free_valid,
    input logic [     CTX_W-1:0] i_free_stage_ctx [FREE_DELAY],
    input logic [    PAGE_W-1:0] i_free_stage_page[FREE_DELAY],
    input logic [   NUM_CTX-1:0] i_wr_valid,
    input logic [    PAGE_W-1:0] i_wr_page        [   NUM_CTX],
    input logic [    PAGE_W-1:0] i_rd_page        [   NUM_CTX]
);

  localparam int ORDER_W = PAGE_W + 1;
  localparam int COUNT_W = $clog2(PAGES + 1);
  localparam int UNREAD_W = $clog2(SMP_WORDS + 1) + 1;

  logic [   PAGES-1:0] held_r;
  logic [   CTX_W-1:0] owner_r      [                 PAGES];
  logic [ ORDER_W-1:0] seq_r        [                 PAGES];
  logic [   PAGES-1:0] in_flight;
  logic [   PAGES-1:0] mine;
  logic [ NUM_CTX-1:0] free_pending;
  logic [ COUNT_W-1:0] owned_count  [               NUM_CTX];
  logic [UNREAD_W-1:0] unread_r     [               NUM_CTX];
  // verilator lint_off UNUSEDSIGNAL
  logic [  PAGE_W-1:0] place_page_r [NUM_CTX * 2 ** ORDER_W];
  logic [ COUNT_W-1:0] pages_r      [               NUM_CTX];
  logic [        15:0] pages_total;
  // verilator lint_on UNUSEDSIGNAL

  // Shadow of the pool traffic
  page_shadow #(
      .PAGES   (PAGES),
      .CONTEXTS(NUM_CTX)
  ) u_shadow (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc      (i_alloc),
      .i_alloc_page (i_alloc_page),
      .i_alloc_ctx  (i_alloc_ctx),
      .i_free       (i_free),
      .i_free_page  (i_free_page),
      .i_free_ctx   (i_free_ctx),
      .i_flush      (i_flush),
      .i_flush_ctx  (i_flush_ctx),
      .i_chain_valid(i_wr_valid),
      .i_last_page  (i_wr_page),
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

  // Vectors stored and not yet read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        unread_r[ctx] <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (i_ctx_flush[ctx]) begin
          unread_r[ctx] <= '0;
        end else begin
          unread_r[ctx] <= unread_r[ctx] + UNREAD_W'(i_store && i_store_ctx == CTX_W'(ctx)) -
              UNREAD_W'(i_read && i_read_ctx == CTX_W'(ctx));
        end
      end
    end
  end

  // Pages whose free is in the delay line
  always_comb begin
    in_flight = '0;
    free_pending = '0;
    for (int stage = 0; stage < FREE_DELAY; stage++) begin
      if (i_free_valid[stage]) begin
        in_flight[i_free_stage_page[stage]]   = 1'b1;
        free_pending[i_free_stage_ctx[stage]] = 1'b1;
      end
    end
  end

  a_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> held_r[i_free_page]);
  a_free_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free |-> owner_r[i_free_page] == i_free_ctx);
  a_free_not_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_free && i_flush) |-> i_free_ctx != i_flush_ctx);
  a_free_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_free && i_alloc) |-> i_free_page != i_alloc_page);
  a_alloc_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !held_r[i_alloc_page]);
  a_flush_no_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_flush && i_alloc && i_alloc_ctx == i_flush_ctx));

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
    logic [ORDER_W-1:0] first_seq;
    logic [ORDER_W-1:0] length;

    assign first_seq = seq_r[i_rd_page[ctx]];
    assign length = seq_r[i_wr_page[ctx]] - first_seq;

    a_drained :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (unread_r[ctx] == '0 && !free_pending[ctx] && !i_flush_wait[ctx]) |->
        owned_count[ctx] <= COUNT_W'(1));

    for (genvar page = 0; page < PAGES; page++) begin : g_page
      logic [ORDER_W-1:0] place;
      assign place = seq_r[page] - first_seq;

      a_page_reachable :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (mine[page] && owner_r[page] == CTX_W'(ctx) && !i_flush_wait[ctx]) |->
          i_wr_valid[ctx] && place <= length);
    end
  end

endmodule
