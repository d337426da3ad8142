// Formal harness of jmd_page_pool
module pool_props #(
    parameter  int PAGES      = 8,
    parameter  int OWNERS     = 4,
    parameter  int FREE_PORTS = 1,
    localparam int PAGE_W     = (PAGES > 1) ? $clog2(PAGES) : 1,
    localparam int OWNER_W    = (OWNERS > 1) ? $clog2(OWNERS) : 1
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_alloc,
    input logic [   OWNER_W-1:0] i_alloc_owner,
    input logic [FREE_PORTS-1:0] i_free,
    input logic [    PAGE_W-1:0] i_free_page  [FREE_PORTS],
    input logic                  i_flush,
    input logic [   OWNER_W-1:0] i_flush_owner
);

  localparam int COUNT_W = $clog2(PAGES + 1);

  logic               init_r = 1'b1;
  logic               alloc_valid;
  logic [ PAGE_W-1:0] alloc_page;
  logic [COUNT_W-1:0] free_count;
  logic [  PAGES-1:0] held_r;
  logic [OWNER_W-1:0] owner_r         [PAGES];
  logic [COUNT_W-1:0] held_count;
  logic [  PAGES-1:0] below_candidate;
  logic [FREE_PORTS-1:0] stray;
  logic [COUNT_W-1:0] stray_total;
  logic [COUNT_W-1:0] stray_owned     [OWNERS];
  logic [COUNT_W-1:0] strays_r;
  logic [COUNT_W-1:0] owner_strays_r  [OWNERS];
  logic               reissue;
  logic               reissue_r;
  logic [ PAGE_W-1:0] reissue_page_r;
  logic               lost_r;

  jmd_page_pool #(
      .PAGES     (PAGES),
      .OWNERS    (OWNERS),
      .FREE_PORTS(FREE_PORTS)
  ) u_pool (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_alloc_valid(alloc_valid),
      .o_alloc_page (alloc_page),
      .i_alloc      (i_alloc),
      .i_alloc_owner(i_alloc_owner),
      .i_free       (i_free),
      .i_free_page  (i_free_page),
      .i_flush      (i_flush),
      .i_flush_owner(i_flush_owner),
      .o_free_count (free_count)
  );

  // Reset in the first cycle
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Users of the pool
  // A user takes a page only when one is offered, and never allocates to the
  // owner it flushes in the same cycle. Frees are not constrained at all, so
  // the proof also says what the pool does when a user frees a page it does
  // not hold.
  always_comb begin
    if (i_rst_n) begin
      m_alloc_offered : assume (!i_alloc || alloc_valid);
      m_flush_no_alloc : assume (!(i_flush && i_alloc && i_alloc_owner == i_flush_owner));
      m_owner_range : assume (int'(i_alloc_owner) < OWNERS && int'(i_flush_owner) < OWNERS);
    end
  end

  // Reference map
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int page = 0; page < PAGES; page++) begin
        if (i_flush && held_r[page] && owner_r[page] == i_flush_owner) begin
          held_r[page] <= 1'b0;
        end
      end
      for (int port = 0; port < FREE_PORTS; port++) begin
        if (i_free[port]) begin
          held_r[i_free_page[port]] <= 1'b0;
        end
      end
      if (i_alloc) begin
        held_r[alloc_page] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      owner_r[alloc_page] <= i_alloc_owner;
    end
  end

  always_comb begin
    held_count = '0;
    for (int page = 0; page < PAGES; page++) begin
      held_count = held_count + COUNT_W'(held_r[page]);
      below_candidate[page] = page < int'(alloc_page);
    end
  end

  // Stray frees
  // A free is stray when its page is not held, is returned by the flush of
  // the same cycle, or was named by a lower port. Each stray free adds one to
  // the pool's free count and takes one from the count of the page's recorded
  // owner, unless that owner is being flushed. A flush adds the owner's count
  // to the free count, so it takes that owner's stray frees back out.
  always_comb begin
    stray = '0;
    stray_total = '0;
    reissue = 1'b0;
    for (int owner = 0; owner < OWNERS; owner++) begin
      stray_owned[owner] = '0;
    end
    for (int port = 0; port < FREE_PORTS; port++) begin
      logic repeated;
      repeated = 1'b0;
      for (int other = 0; other < port; other++) begin
        repeated = repeated || (i_free[other] && i_free_page[other] == i_free_page[port]);
      end
      stray[port] = i_free[port] && (!held_r[i_free_page[port]] || repeated ||
          (i_flush && owner_r[i_free_page[port]] == i_flush_owner));
      if (stray[port]) begin
        stray_total = stray_total + 1'b1;
        if (!(i_flush && u_pool.owner_r[i_free_page[port]] == i_flush_owner)) begin
          stray_owned[u_pool.owner_r[i_free_page[port]]] =
              stray_owned[u_pool.owner_r[i_free_page[port]]] + 1'b1;
        end
      end
      reissue = reissue || (i_free[port] && i_alloc && i_free_page[port] == alloc_page);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strays_r <= '0;
      lost_r <= 1'b0;
      reissue_r <= 1'b0;
      for (int owner = 0; owner < OWNERS; owner++) begin
        owner_strays_r[owner] <= '0;
      end
    end else begin
      strays_r <= strays_r + stray_total - (i_flush ? owner_strays_r[i_flush_owner] : '0);
      lost_r <= lost_r || reissue;
      reissue_r <= reissue;
      for (int owner = 0; owner < OWNERS; owner++) begin
        if (i_flush && i_flush_owner == OWNER_W'(owner)) begin
          owner_strays_r[owner] <= '0;
        end else begin
          owner_strays_r[owner] <= owner_strays_r[owner] + stray_owned[owner];
        end
      end
    end
    reissue_page_r <= alloc_page;
  end

  // Properties
  // Until a free names the page being allocated in the same cycle, the map
  // and the candidate follow the pages held, and the counts are off by
  // exactly the stray frees. Such a free leaves the page in the free map, so
  // it will be handed out again while its taker still holds it.
  always_comb begin
    if (i_rst_n && !lost_r) begin
      p_candidate_free : assert (!alloc_valid || !held_r[alloc_page]);
      p_candidate_lowest : assert (!alloc_valid || (below_candidate & ~held_r) == '0);
      p_none_lost : assert (alloc_valid == (held_r != '1));
      p_free_count : assert (free_count == COUNT_W'(PAGES) - held_count + strays_r);
      p_free_map : assert (u_pool.free_r == ~held_r);
    end
    if (i_rst_n && reissue_r) begin
      p_reissued : assert (u_pool.free_r[reissue_page_r]);
    end
  end

  for (genvar page = 0; page < PAGES; page++) begin : g_page
    always_comb begin
      if (i_rst_n && !lost_r) begin
        p_page_owner : assert (!held_r[page] || u_pool.owner_r[page] == owner_r[page]);
      end
    end
  end

  for (genvar owner = 0; owner < OWNERS; owner++) begin : g_owner
    logic [COUNT_W-1:0] owned;

    always_comb begin
      owned = '0;
      for (int page = 0; page < PAGES; page++) begin
        owned = owned + COUNT_W'(held_r[page] && owner_r[page] == OWNER_W'(owner));
      end
    end

    always_comb begin
      if (i_rst_n && !lost_r) begin
        p_owner_count : assert (u_pool.owner_count_r[owner] == owned - owner_strays_r[owner]);
      end
    end
  end

endmodule
