// Concurrent assertions of the jmd_apri_chain page formal properties
module apri_sva
  import jmd_pkg::*;
#(
    localparam int PAGES  = APR_PAGES,
    localparam int PAGE_W = APR_PAGE_W
) (
    input logic              i_clk,
    input logic              i_rst_n,
    // pool traffic
    input logic              i_alloc,
    input logic [PAGE_W-1:0] i_alloc_page,
    input logic [ CTX_W-1:0] i_alloc_ctx,
    input logic              i_free,
    input logic [PAGE_W-1:0] i_free_page,
    input logic [ CTX_W-1:0] i_free_ctx,
    input logic              i_flush,
    input logic [ CTX_W-1:0] i_flush_ctx,
    // unit internals
    input logic [NUM_CTX-1:0] i_wr_valid,
    input logic [ PAGE_W-1:0] i_wr_page [NUM_CTX]
);

  localparam int ORDER_W = PAGE_W + 1;
  localparam int COUNT_W = $clog2(PAGES + 1);

  logic [  PAGES-1:0] held_r;
  logic [  CTX_W-1:0] owner_r     [                 PAGES];
  // verilator lint_off UNUSEDSIGNAL
  logic [COUNT_W-1:0] pages_r     [               NUM_CTX];
  logic [       15:0] pages_total;
  logic [ORDER_W-1:0] seq_r       [                 PAGES];
  logic [ PAGE_W-1:0] place_page_r[NUM_CTX * 2 ** ORDER_W];
  logic [  PAGES-1:0] mine;
  logic [COUNT_W-1:0] owned_count [               NUM_CTX];
  // verilator lint_on UNUSEDSIGNAL

  // Shadow of the pool traffic. Only the held map and the owners are
  // checked, so no page counts as in flight.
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
      .i_in_flight  ('0),
      .o_held       (held_r),
      .o_owner      (owner_r),
      .o_seq        (seq_r),
      .o_place_page (place_page_r),
      .o_mine       (mine),
      .o_pages      (pages_r),
      .o_owned_count(owned_count),
      .o_pages_total(pages_total)
  );

  a_alloc_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !held_r[i_alloc_page]);
  a_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free |-> held_r[i_free_page] && owner_r[i_free_page] == i_free_ctx);
  a_free_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_free && i_alloc) |-> i_free_page != i_alloc_page);
  a_free_not_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_free && i_flush) |-> i_free_ctx != i_flush_ctx);
  a_flush_no_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_flush && i_alloc && i_alloc_ctx == i_flush_ctx));

endmodule
