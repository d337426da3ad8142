// Concurrent assertions of the jmd_egress page formal properties
module egress_sva
  import jmd_pkg::*;
#(
    localparam int PAGES  = EGR_PAGES,
    localparam int PAGE_W = EGR_PAGE_W
) (
    input logic               i_clk,
    input logic               i_rst_n,
    // pool traffic
    input logic               i_alloc,
    input logic [ PAGE_W-1:0] i_alloc_page,
    input logic [  CTX_W-1:0] i_alloc_ctx,
    input logic               i_free,
    input logic [ PAGE_W-1:0] i_free_page,
    input logic [  CTX_W-1:0] i_free_ctx,
    input logic               i_flush,
    input logic [  CTX_W-1:0] i_flush_ctx,
    // pages whose last word is picked and not yet released
    input logic [  PAGES-1:0] i_in_flight,
    // chains
    input logic [NUM_CTX-1:0] i_live,
    input logic [NUM_CTX-1:0] i_reading,
    input logic [ PAGE_W-1:0] i_rd_page   [NUM_CTX],
    input logic [ PAGE_W-1:0] i_last_page [NUM_CTX]
);

  localparam int ORDER_W = PAGE_W + 1;
  localparam int COUNT_W = $clog2(PAGES + 1);

  logic [  PAGES-1:0] held_r;
  logic [  CTX_W-1:0] owner_r     [                 PAGES];
  logic [ORDER_W-1:0] seq_r       [                 PAGES];
  logic [  PAGES-1:0] mine;
  // verilator lint_off UNUSEDSIGNAL
  logic [ PAGE_W-1:0] place_page_r[NUM_CTX * 2 ** ORDER_W];
  logic [COUNT_W-1:0] pages_r     [               NUM_CTX];
  logic [COUNT_W-1:0] owned_count [               NUM_CTX];
  logic [       15:0] pages_total;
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
      .i_chain_valid(i_live),
      .i_last_page  (i_last_page),
      .i_in_flight  (i_in_flight),
      .o_held       (held_r),
      .o_owner      (owner_r),
      .o_seq        (seq_r),
      .o_place_page (place_page_r),
      .o_mine       (mine),
      .o_pages      (pages_r),
      .o_owned_count(owned_count),
      .o_pages_total(pages_total)
  );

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
    assign length = seq_r[i_last_page[ctx]] - first_seq;

    for (genvar page = 0; page < PAGES; page++) begin : g_page
      logic [ORDER_W-1:0] place;
      assign place = seq_r[page] - first_seq;

      a_page_reachable :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (mine[page] && owner_r[page] == CTX_W'(ctx)) |->
          i_live[ctx] && i_reading[ctx] && place <= length);
    end
  end

endmodule
