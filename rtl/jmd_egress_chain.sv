// Egress page chains, one per context, with their write and read pointers.
//
// Each new page from the pool is linked behind the context's newest page.
// The writer and the reader walk the chain one slot per word, and a pointer
// that reaches the end of the newest page waits past its last slot
// (EGR_PAGE_END) until the next page comes. A page leaves the chain when its
// last word is released.
module jmd_egress_chain
  import jmd_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // pages from the pool
    input  logic                    i_alloc,
    input  logic [       CTX_W-1:0] i_alloc_ctx,
    input  logic [  EGR_PAGE_W-1:0] i_alloc_page,
    // word writes and finished picks
    input  logic                    i_write,
    input  logic [       CTX_W-1:0] i_write_ctx,
    input  logic [     NUM_CTX-1:0] i_pick_done,
    // word release
    input  logic                    i_release,
    input  logic [       CTX_W-1:0] i_release_ctx,
    input  logic [  EGR_PAGE_W-1:0] i_release_page,
    input  logic [EGR_OFFSET_W-1:0] i_release_slot,
    output logic                    o_page_free,
    // flush
    input  logic                    i_finish,
    input  logic [       CTX_W-1:0] i_finish_ctx,
    // pointers
    output logic [  EGR_PAGE_W-1:0] o_wr_page     [NUM_CTX],
    output logic [  EGR_SLOT_W-1:0] o_wr_slot     [NUM_CTX],
    output logic [  EGR_PAGE_W-1:0] o_rd_page     [NUM_CTX],
    output logic [  EGR_SLOT_W-1:0] o_rd_slot     [NUM_CTX]
);

  localparam logic [EGR_SLOT_W-1:0] LAST_SLOT = EGR_SLOT_W'(EGR_PAGE_WORDS - 1);

  logic                  page_free;
  logic [EGR_PAGE_W-1:0] link_r        [EGR_PAGES];
  logic [   NUM_CTX-1:0] rsv_valid_r;
  logic [EGR_PAGE_W-1:0] rsv_page_r    [  NUM_CTX];
  logic [EGR_PAGE_W-1:0] wr_page_r     [  NUM_CTX];
  logic [EGR_SLOT_W-1:0] wr_slot_r     [  NUM_CTX];
  logic [EGR_PAGE_W-1:0] rd_page_r     [  NUM_CTX];
  logic [EGR_SLOT_W-1:0] rd_slot_r     [  NUM_CTX];
  logic [   NUM_CTX-1:0] rsv_valid_nxt;
  logic [EGR_PAGE_W-1:0] rsv_page_nxt  [  NUM_CTX];
  logic [EGR_PAGE_W-1:0] wr_page_nxt   [  NUM_CTX];
  logic [EGR_SLOT_W-1:0] wr_slot_nxt   [  NUM_CTX];
  logic [EGR_PAGE_W-1:0] rd_page_nxt   [  NUM_CTX];
  logic [EGR_SLOT_W-1:0] rd_slot_nxt   [  NUM_CTX];

  assign page_free = i_release && i_release_slot == EGR_OFFSET_W'(EGR_PAGE_WORDS - 1);

  // Pointer updates
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      logic alloc_here;
      logic write_here;
      logic pick_here;
      logic free_here;

      alloc_here = i_alloc && i_alloc_ctx == CTX_W'(ctx);
      write_here = i_write && i_write_ctx == CTX_W'(ctx);
      pick_here = i_pick_done[ctx];
      free_here = page_free && i_release_ctx == CTX_W'(ctx);

      rsv_valid_nxt[ctx] = rsv_valid_r[ctx];
      rsv_page_nxt[ctx] = rsv_page_r[ctx];
      wr_page_nxt[ctx] = wr_page_r[ctx];
      wr_slot_nxt[ctx] = wr_slot_r[ctx];
      rd_page_nxt[ctx] = rd_page_r[ctx];
      rd_slot_nxt[ctx] = rd_slot_r[ctx];

      // Writer
      if (write_here) begin
        if (wr_slot_r[ctx] != LAST_SLOT) begin
          wr_slot_nxt[ctx] = wr_slot_r[ctx] + 1'b1;
        end else if (rsv_valid_r[ctx] && rsv_page_r[ctx] != wr_page_r[ctx]) begin
          wr_page_nxt[ctx] = link_r[wr_page_r[ctx]];
          wr_slot_nxt[ctx] = '0;
        end else begin
          wr_slot_nxt[ctx] = EGR_PAGE_END;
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
          rd_slot_nxt[ctx] = EGR_PAGE_END;
        end
      end

      // The newest page left the chain
      if (free_here && rsv_valid_r[ctx] && rsv_page_r[ctx] == i_release_page) begin
        rsv_valid_nxt[ctx] = 1'b0;
      end

      // New page at the end of the chain
      if (alloc_here) begin
        rsv_valid_nxt[ctx] = 1'b1;
        rsv_page_nxt[ctx]  = i_alloc_page;
        if (wr_slot_nxt[ctx] == EGR_PAGE_END) begin
          wr_page_nxt[ctx] = i_alloc_page;
          wr_slot_nxt[ctx] = '0;
        end
        if (rd_slot_nxt[ctx] == EGR_PAGE_END) begin
          rd_page_nxt[ctx] = i_alloc_page;
          rd_slot_nxt[ctx] = '0;
        end
      end

      if (i_finish && i_finish_ctx == CTX_W'(ctx)) begin
        rsv_valid_nxt[ctx] = 1'b0;
        wr_slot_nxt[ctx]   = EGR_PAGE_END;
        rd_slot_nxt[ctx]   = EGR_PAGE_END;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_valid_r <= '0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        rsv_page_r[ctx] <= '0;
        wr_page_r[ctx]  <= '0;
        wr_slot_r[ctx]  <= EGR_PAGE_END;
        rd_page_r[ctx]  <= '0;
        rd_slot_r[ctx]  <= EGR_PAGE_END;
      end
    end else begin
      rsv_valid_r <= rsv_valid_nxt;
      rsv_page_r  <= rsv_page_nxt;
      wr_page_r   <= wr_page_nxt;
      wr_slot_r   <= wr_slot_nxt;
      rd_page_r   <= rd_page_nxt;
      rd_slot_r   <= rd_slot_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc && rsv_valid_r[i_alloc_ctx]) begin
      link_r[rsv_page_r[i_alloc_ctx]] <= i_alloc_page;
    end
  end

  assign o_page_free = page_free;
  assign o_wr_page   = wr_page_r;
  assign o_wr_slot   = wr_slot_r;
  assign o_rd_page   = rd_page_r;
  assign o_rd_slot   = rd_slot_r;

`ifndef SYNTHESIS
  a_write_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write |-> wr_slot_r[i_write_ctx] != EGR_PAGE_END);
`endif

endmodule
