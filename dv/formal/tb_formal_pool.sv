// jmd_page_pool under random use, checked by pool_sva. With STRAY set, the
// users also free pages they do not hold, which the pool's own assertions
// reject, so that bench is built without them.
module tb_formal_pool #(
    parameter int PAGES      = 8,
    parameter int OWNERS     = 4,
    parameter int FREE_PORTS = 1,
    parameter bit STRAY      = 1'b0
) (
    input  logic i_clk,
    output int   o_flushed,
    output int   o_empty,
    output int   o_stray,
    output int   o_reissued
);

  localparam int PAGE_W = $clog2(PAGES);
  localparam int OWNER_W = $clog2(OWNERS);
  localparam int COUNT_W = $clog2(PAGES + 1);

  logic               rst_n;
  logic               alloc_valid;
  logic [ PAGE_W-1:0] alloc_page;
  logic               alloc;
  logic [OWNER_W-1:0] alloc_owner;
  logic [FREE_PORTS-1:0] free;
  logic [ PAGE_W-1:0] free_page     [FREE_PORTS];
  logic               flush;
  logic [OWNER_W-1:0] flush_owner;
  logic [COUNT_W-1:0] free_count;
  logic [  PAGES-1:0] held_r;
  logic [OWNER_W-1:0] owner_r       [PAGES];
  int                 alloc_percent;
  int                 free_percent;
  logic [ PAGE_W-1:0] start_r;
  logic               flush_roll_r;
  logic [OWNER_W-1:0] flush_owner_r;
  logic               alloc_roll_r;
  logic [OWNER_W-1:0] alloc_owner_r;
  logic [FREE_PORTS-1:0] free_roll_r;
  logic [FREE_PORTS-1:0] stray_roll_r;
  logic [ PAGE_W-1:0] stray_page_r  [FREE_PORTS];
  logic               reissue_roll_r;
  logic [ PAGE_W-1:0] free_pick;
  logic [  PAGES-1:0] taken;

  tb_formal_reset u_reset (
      .i_clk  (i_clk),
      .o_rst_n(rst_n)
  );

  jmd_page_pool #(
      .PAGES     (PAGES),
      .OWNERS    (OWNERS),
      .FREE_PORTS(FREE_PORTS)
  ) u_pool (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .o_alloc_valid(alloc_valid),
      .o_alloc_page (alloc_page),
      .i_alloc      (alloc),
      .i_alloc_owner(alloc_owner),
      .i_free       (free),
      .i_free_page  (free_page),
      .i_flush      (flush),
      .i_flush_owner(flush_owner),
      .o_free_count (free_count)
  );

  pool_sva #(
      .PAGES     (PAGES),
      .OWNERS    (OWNERS),
      .FREE_PORTS(FREE_PORTS)
  ) u_sva (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_alloc_valid(alloc_valid),
      .i_alloc_page (alloc_page),
      .i_alloc      (alloc),
      .i_alloc_owner(alloc_owner),
      .i_free       (free),
      .i_free_page  (free_page),
      .i_flush      (flush),
      .i_flush_owner(flush_owner),
      .i_free_count (free_count),
      .i_free_map   (u_pool.free_r),
      .i_page_owner (u_pool.owner_r),
      .i_owner_count(u_pool.owner_count_r)
  );

  // Pages held by the stimulus
  always @(posedge i_clk) begin
    if (!rst_n) begin
      held_r <= '0;
    end else begin
      for (int page = 0; page < PAGES; page++) begin
        if (flush && held_r[page] && owner_r[page] == flush_owner) begin
          held_r[page] <= 1'b0;
        end
      end
      for (int port = 0; port < FREE_PORTS; port++) begin
        if (free[port]) begin
          held_r[free_page[port]] <= 1'b0;
        end
      end
      if (alloc) begin
        held_r[alloc_page]  <= 1'b1;
        owner_r[alloc_page] <= alloc_owner;
      end
    end
  end

  // Stimulus
  // Legal requests only, unless STRAY is set: a flush spares the owner being
  // allocated to, and each port frees a different held page of another owner
  // than the one flushed. With STRAY, a port now and then frees any other
  // page than the one being allocated, held or not, and rarely that one too.
  always @(posedge i_clk) begin
    start_r        <= PAGE_W'($urandom_range(PAGES - 1));
    flush_roll_r   <= $urandom_range(31) == 0;
    flush_owner_r  <= OWNER_W'($urandom_range(OWNERS - 1));
    alloc_roll_r   <= $urandom_range(99) < alloc_percent;
    alloc_owner_r  <= OWNER_W'($urandom_range(OWNERS - 1));
    reissue_roll_r <= STRAY && $urandom_range(1999) == 0;
    for (int port = 0; port < FREE_PORTS; port++) begin
      free_roll_r[port]  <= $urandom_range(99) < free_percent;
      stray_roll_r[port] <= STRAY && $urandom_range(15) == 0;
      stray_page_r[port] <= PAGE_W'($urandom_range(PAGES - 1));
    end
  end

  always_comb begin
    free_pick = '0;
    flush = rst_n && flush_roll_r;
    flush_owner = flush_owner_r;
    alloc = rst_n && alloc_valid && alloc_roll_r;
    alloc_owner = alloc_owner_r;
    if (flush && alloc && alloc_owner == flush_owner) begin
      alloc_owner = alloc_owner + 1'b1;
    end

    free = '0;
    taken = '0;
    for (int port = 0; port < FREE_PORTS; port++) begin
      free_page[port] = '0;
      if (rst_n && stray_roll_r[port] && !(alloc && stray_page_r[port] == alloc_page)) begin
        free[port] = 1'b1;
        free_page[port] = stray_page_r[port];
      end else begin
        for (int step = 0; step < PAGES; step++) begin
          free_pick = start_r + PAGE_W'(step + port);
          if (rst_n && free_roll_r[port] && !free[port] && held_r[free_pick] && !taken[free_pick] &&
              !(flush && owner_r[free_pick] == flush_owner)) begin
            free[port] = 1'b1;
            free_page[port] = free_pick;
          end
        end
      end
      if (free[port]) begin
        taken[free_page[port]] = 1'b1;
      end
    end
    if (rst_n && reissue_roll_r && alloc) begin
      free[0] = 1'b1;
      free_page[0] = alloc_page;
    end
  end

  initial begin
    o_flushed = 0;
    o_empty = 0;
    o_stray = 0;
    o_reissued = 0;
    alloc_percent = 50;
    free_percent = 50;
  end

  always @(posedge i_clk) begin
    if ($urandom_range(127) == 0) begin
      alloc_percent <= 20 + 30 * $urandom_range(2);
      free_percent  <= 20 + 30 * $urandom_range(2);
    end
  end

  // Coverage of the checks
  always @(posedge i_clk) begin
    if (rst_n && flush && u_pool.owner_count_r[flush_owner] > 1) begin
      o_flushed <= o_flushed + 1;
    end
    if (rst_n && !alloc_valid) begin
      o_empty <= o_empty + 1;
    end
    if (rst_n && u_sva.stray != '0 && !u_sva.lost_r) begin
      o_stray <= o_stray + 1;
    end
    if (rst_n && u_sva.reissue) begin
      o_reissued <= o_reissued + 1;
    end
  end

endmodule
