// Concurrent assertions of the jmd_page_pool formal properties
module pool_sva #(
    parameter  int PAGES      = 8,
    parameter  int OWNERS     = 4,
    parameter  int FREE_PORTS = 1,
    localparam int PAGE_W     = (PAGES > 1) ? $clog2(PAGES) : 1,
    localparam int OWNER_W    = (OWNERS > 1) ? $clog2(OWNERS) : 1,
    localparam int COUNT_W    = $clog2(PAGES + 1)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_alloc_valid,
    input logic [    PAGE_W-1:0] i_alloc_page,
    input logic                  i_alloc,
    input logic [   OWNER_W-1:0] i_alloc_owner,
    input logic [FREE_PORTS-1:0] i_free,
    input logic [    PAGE_W-1:0] i_free_page  [FREE_PORTS],
    input logic                  i_flush,
    input logic [   OWNER_W-1:0] i_flush_owner,
    input logic [   COUNT_W-1:0] i_free_count,
    // pool internals
    input logic [     PAGES-1:0] i_free_map,
    input logic [   OWNER_W-1:0] i_page_owner [     PAGES],
    input logic [   COUNT_W-1:0] i_owner_count[    OWNERS]
);

  logic [     PAGES-1:0] held_r;
  logic [   OWNER_W-1:0] owner_r         [ PAGES];
  logic [   COUNT_W-1:0] held_count;
  logic [     PAGES-1:0] below_candidate;
  logic [   COUNT_W-1:0] owned           [OWNERS];
  logic [FREE_PORTS-1:0] stray;
  logic [   COUNT_W-1:0] stray_total;
  logic [   COUNT_W-1:0] stray_owned     [OWNERS];
  logic [   COUNT_W-1:0] strays_r;
  logic [   COUNT_W-1:0] owner_strays_r  [OWNERS];
  logic                  reissue;
  logic                  lost_r;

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
        held_r[i_alloc_page] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      owner_r[i_alloc_page] <= i_alloc_owner;
    end
  end

  always_comb begin
    held_count = '0;
    for (int owner = 0; owner < OWNERS; owner++) begin
      owned[owner] = '0;
    end
    for (int page = 0; page < PAGES; page++) begin
      held_count = held_count + COUNT_W'(held_r[page]);
      below_candidate[page] = page < int'(i_alloc_page);
      if (held_r[page]) begin
        owned[owner_r[page]] = owned[owner_r[page]] + 1'b1;
      end
    end
  end

  // Stray frees, counted as in pool_props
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
        if (!(i_flush && i_page_owner[i_free_page[port]] == i_flush_owner)) begin
          stray_owned[i_page_owner[i_free_page[port]]] =
              stray_owned[i_page_owner[i_free_page[port]]] + 1'b1;
        end
      end
      reissue = reissue || (i_free[port] && i_alloc && i_free_page[port] == i_alloc_page);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strays_r <= '0;
      lost_r   <= 1'b0;
      for (int owner = 0; owner < OWNERS; owner++) begin
        owner_strays_r[owner] <= '0;
      end
    end else begin
      strays_r <= strays_r + stray_total - (i_flush ? owner_strays_r[i_flush_owner] : '0);
      lost_r   <= lost_r || reissue;
      for (int owner = 0; owner < OWNERS; owner++) begin
        if (i_flush && i_flush_owner == OWNER_W'(owner)) begin
          owner_strays_r[owner] <= '0;
        end else begin
          owner_strays_r[owner] <= owner_strays_r[owner] + stray_owned[owner];
        end
      end
    end
  end

  // Users of the pool
  m_alloc_offered :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> i_alloc_valid);
  m_flush_no_alloc :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_flush && i_alloc && i_alloc_owner == i_flush_owner));
  m_owner_range :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(i_alloc_owner) < OWNERS && int'(i_flush_owner) < OWNERS);

  // Properties
  a_candidate_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || lost_r)
      i_alloc_valid |-> !held_r[i_alloc_page]);
  a_candidate_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || lost_r)
      i_alloc_valid |-> (below_candidate & ~held_r) == '0);
  a_none_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || lost_r)
      i_alloc_valid == (held_r != '1));
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || lost_r)
      i_free_count == COUNT_W'(PAGES) - held_count + strays_r);
  a_free_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || lost_r) i_free_map == ~held_r);
  a_reissued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reissue |=> i_free_map[$past(i_alloc_page)]);

  for (genvar page = 0; page < PAGES; page++) begin : g_page
    a_page_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || lost_r)
        held_r[page] |-> i_page_owner[page] == owner_r[page]);
  end

  for (genvar owner = 0; owner < OWNERS; owner++) begin : g_owner
    a_owner_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || lost_r)
        i_owner_count[owner] == owned[owner] - owner_strays_r[owner]);
  end

endmodule
