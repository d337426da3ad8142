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

  logic [  PAGES-1:0] held_r;
  logic [  CTX_W-1:0] owner_r[PAGES];
  logic [ORDER_W-1:0] seq_r  [PAGES];

  // Shadow map
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int page = 0; page < PAGES; page++) begin
        if (i_flush && held_r[page] && owner_r[page] == i_flush_ctx) begin
          held_r[page] <= 1'b0;
        end
      end
      if (i_free) begin
        held_r[i_free_page] <= 1'b0;
      end
      if (i_alloc) begin
        held_r[i_alloc_page] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      owner_r[i_alloc_page] <= i_alloc_ctx;
      seq_r[i_alloc_page]   <= i_live[i_alloc_ctx] ? seq_r[i_last_page[i_alloc_ctx]] + 1'b1 : '0;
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
    assign length = seq_r[i_last_page[ctx]] - first_seq;

    for (genvar page = 0; page < PAGES; page++) begin : g_page
      logic [ORDER_W-1:0] place;
      assign place = seq_r[page] - first_seq;

      a_page_reachable :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (held_r[page] && owner_r[page] == CTX_W'(ctx) && !i_in_flight[page]) |->
          i_live[ctx] && i_reading[ctx] && place <= length);
    end
  end

endmodule
