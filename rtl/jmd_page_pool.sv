// Page allocator with a free map, page owners and a flush of one owner.
//
// Free pages are kept as a bitmap, and the lowest free page is found ahead of
// time into a registered candidate, so a page can be taken in every cycle.
// Each allocated page records its owner, which lets a flush return all pages
// of one owner in a single cycle without walking the owner's chain.
module jmd_page_pool #(
    parameter  int PAGES      = 64,
    parameter  int OWNERS     = 16,
    parameter  int FREE_PORTS = 1,
    localparam int PAGE_W     = (PAGES > 1) ? $clog2(PAGES) : 1,
    localparam int OWNER_W    = (OWNERS > 1) ? $clog2(OWNERS) : 1,
    localparam int COUNT_W    = $clog2(PAGES + 1)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // allocation
    output logic                  o_alloc_valid,
    output logic [    PAGE_W-1:0] o_alloc_page,
    input  logic                  i_alloc,
    input  logic [   OWNER_W-1:0] i_alloc_owner,
    // single frees
    input  logic [FREE_PORTS-1:0] i_free,
    input  logic [    PAGE_W-1:0] i_free_page  [FREE_PORTS],
    // owner flush
    input  logic                  i_flush,
    input  logic [   OWNER_W-1:0] i_flush_owner,
    output logic [   COUNT_W-1:0] o_free_count
);

  logic [  PAGES-1:0] free_r;
  logic [  PAGES-1:0] free_nxt;
  logic [OWNER_W-1:0] owner_r           [ PAGES];
  logic [  PAGES-1:0] alloc_mask;
  logic [  PAGES-1:0] release_mask;
  logic [  PAGES-1:0] flush_mask;
  logic [ PAGE_W-1:0] candidate_r;
  logic [ PAGE_W-1:0] candidate_nxt;
  logic               candidate_valid_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] owner_count_r     [OWNERS];
  logic [COUNT_W-1:0] flush_count;
  logic [COUNT_W-1:0] release_count;

  // Map updates
  always_comb begin
    alloc_mask = '0;
    if (i_alloc) begin
      alloc_mask[candidate_r] = 1'b1;
    end
  end

  always_comb begin
    release_mask  = '0;
    release_count = '0;
    for (int port = 0; port < FREE_PORTS; port++) begin
      if (i_free[port]) begin
        release_mask[i_free_page[port]] = 1'b1;
        release_count = release_count + 1'b1;
      end
    end
  end

  always_comb begin
    for (int page = 0; page < PAGES; page++) begin
      flush_mask[page] = i_flush && !free_r[page] && (owner_r[page] == i_flush_owner);
    end
  end

  assign flush_count = i_flush ? owner_count_r[i_flush_owner] : '0;
  assign free_nxt = (free_r & ~alloc_mask) | release_mask | flush_mask;

  // Lowest free page of the next map
  always_comb begin
    candidate_nxt = '0;
    for (int page = PAGES - 1; page >= 0; page--) begin
      if (free_nxt[page]) begin
        candidate_nxt = PAGE_W'(page);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r            <= '1;
      candidate_r       <= '0;
      candidate_valid_r <= 1'b1;
      count_r           <= COUNT_W'(PAGES);
    end else begin
      free_r            <= free_nxt;
      candidate_r       <= candidate_nxt;
      candidate_valid_r <= free_nxt != '0;
      count_r           <= count_r - COUNT_W'(i_alloc) + release_count + flush_count;
    end
  end

  // Owners
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      owner_r[candidate_r] <= i_alloc_owner;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int owner = 0; owner < OWNERS; owner++) begin
        owner_count_r[owner] <= '0;
      end
    end else begin
      for (int owner = 0; owner < OWNERS; owner++) begin
        logic [COUNT_W-1:0] freed;
        freed = '0;
        for (int port = 0; port < FREE_PORTS; port++) begin
          if (i_free[port] && owner_r[i_free_page[port]] == OWNER_W'(owner)) begin
            freed = freed + 1'b1;
          end
        end
        if (i_flush && i_flush_owner == OWNER_W'(owner)) begin
          owner_count_r[owner] <= COUNT_W'(i_alloc && i_alloc_owner == OWNER_W'(owner));
        end else begin
          owner_count_r[owner] <= owner_count_r[owner] - freed +
              COUNT_W'(i_alloc && i_alloc_owner == OWNER_W'(owner));
        end
      end
    end
  end

  assign o_alloc_valid = candidate_valid_r;
  assign o_alloc_page  = candidate_r;
  assign o_free_count  = count_r;

`ifndef SYNTHESIS
  logic [COUNT_W-1:0] map_count;

  always_comb begin
    map_count = '0;
    for (int page = 0; page < PAGES; page++) begin
      map_count = map_count + COUNT_W'(free_r[page]);
    end
  end

  a_alloc_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> candidate_valid_r);
  a_candidate_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      candidate_valid_r |-> free_r[candidate_r]);
  a_candidate_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) candidate_valid_r == (free_r != '0));
  a_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (release_mask & free_r) == '0);
  a_free_not_allocated_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (release_mask & alloc_mask) == '0);
  a_free_not_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (release_mask & flush_mask) == '0);
  a_flush_no_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_flush && i_alloc && i_alloc_owner == i_flush_owner));
  a_count_matches_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == map_count);
`endif

endmodule
