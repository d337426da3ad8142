// Shadow of the pages a pool user holds, for the page proofs
//
// A page is set at its allocation and cleared by its free or by the pool
// flush of its owner. Each page also records its place in the owner's chain,
// counted from the page the context took when its chain was last empty, and
// we keep the page at every place of every chain, so that the harness can
// say which pages lie between the reader and the newest page without walking
// the links.
module page_shadow #(
    parameter  int PAGES    = 8,
    parameter  int CONTEXTS = 2,
    localparam int PAGE_W   = (PAGES > 1) ? $clog2(PAGES) : 1,
    localparam int CTX_W    = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1,
    localparam int ORDER_W  = PAGE_W + 1,
    localparam int COUNT_W  = $clog2(PAGES + 1),
    localparam int PLACES   = CONTEXTS * 2 ** ORDER_W
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    // pool traffic
    input  logic                i_alloc,
    input  logic [  PAGE_W-1:0] i_alloc_page,
    input  logic [   CTX_W-1:0] i_alloc_ctx,
    input  logic                i_free,
    input  logic [  PAGE_W-1:0] i_free_page,
    input  logic [   CTX_W-1:0] i_free_ctx,
    input  logic                i_flush,
    input  logic [   CTX_W-1:0] i_flush_ctx,
    // open chains, their newest pages, and pages whose free is on its way
    input  logic [CONTEXTS-1:0] i_chain_valid,
    input  logic [  PAGE_W-1:0] i_last_page  [CONTEXTS],
    input  logic [   PAGES-1:0] i_in_flight,
    output logic [   PAGES-1:0] o_held,
    output logic [   CTX_W-1:0] o_owner      [   PAGES],
    output logic [ ORDER_W-1:0] o_seq        [   PAGES],
    output logic [  PAGE_W-1:0] o_place_page [  PLACES],
    output logic [   PAGES-1:0] o_mine,
    output logic [ COUNT_W-1:0] o_pages      [CONTEXTS],
    output logic [ COUNT_W-1:0] o_owned_count[CONTEXTS],
    output logic [        15:0] o_pages_total
);

  logic [  PAGES-1:0] held_r;
  logic [  CTX_W-1:0] owner_r     [   PAGES];
  logic [ORDER_W-1:0] seq_r       [   PAGES];
  logic [ PAGE_W-1:0] place_page_r[  PLACES];
  logic [ORDER_W-1:0] new_seq;
  logic [COUNT_W-1:0] pages_r     [CONTEXTS];

  // Held map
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

  // Owner and place of each page
  assign new_seq = i_chain_valid[i_alloc_ctx] ? seq_r[i_last_page[i_alloc_ctx]] + 1'b1 : '0;

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      owner_r[i_alloc_page] <= i_alloc_ctx;
      seq_r[i_alloc_page] <= new_seq;
      place_page_r[{i_alloc_ctx, new_seq}] <= i_alloc_page;
    end
  end

  // Pages each context holds, counted from its pool traffic
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        pages_r[ctx] <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (i_flush && i_flush_ctx == CTX_W'(ctx)) begin
          pages_r[ctx] <= '0;
        end else begin
          pages_r[ctx] <= pages_r[ctx] + COUNT_W'(i_alloc && i_alloc_ctx == CTX_W'(ctx)) -
              COUNT_W'(i_free && i_free_ctx == CTX_W'(ctx));
        end
      end
    end
  end

  // The same counts taken from the held map
  always_comb begin
    o_pages_total = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      o_pages_total = o_pages_total + 16'(pages_r[ctx]);
      o_owned_count[ctx] = '0;
      for (int page = 0; page < PAGES; page++) begin
        o_owned_count[ctx] = o_owned_count[ctx] +
            COUNT_W'(held_r[page] && owner_r[page] == CTX_W'(ctx));
      end
    end
  end

  assign o_held = held_r;
  assign o_owner = owner_r;
  assign o_seq = seq_r;
  assign o_place_page = place_page_r;
  assign o_mine = held_r & ~i_in_flight;
  assign o_pages = pages_r;

endmodule
