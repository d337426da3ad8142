// Egress reservation, space accounting and context flush.
//
// A reservation from the scheduler takes every page its group will touch,
// from the context's reserve first and then from the shared pages up to the
// ceiling, and asks the pool for the new pages over the next cycles. We count
// each context's pages, reserved words and words ready to read, and from them
// the words a reservation can take. A flushed context finishes once its beats
// in flight have left, which returns its pages and sends the abort.
module jmd_egress_rsv
  import jmd_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // reservations and limits
    input  logic                   i_rsv,
    input  logic [      CTX_W-1:0] i_rsv_ctx,
    input  logic [  EGR_GRP_W-1:0] i_rsv_words,
    input  logic [EGR_LIMIT_W-1:0] i_egr_rsv        [NUM_CTX],
    input  logic [EGR_LIMIT_W-1:0] i_egr_ceil       [NUM_CTX],
    input  logic [    NUM_CTX-1:0] i_ctx_flush,
    output logic [EGR_AVAIL_W-1:0] o_words_avail    [NUM_CTX],
    // page requests, and the pool state for the checks
    output logic                   o_alloc,
    output logic [      CTX_W-1:0] o_alloc_ctx,
    input  logic                   i_pool_valid,
    input  logic [EGR_PAGES_W-1:0] i_pool_free_count,
    // word traffic
    input  logic                   i_write,
    input  logic [      CTX_W-1:0] i_write_ctx,
    input  logic [    NUM_CTX-1:0] i_pick_done,
    input  logic                   i_release,
    input  logic [      CTX_W-1:0] i_release_ctx,
    input  logic                   i_page_free,
    input  logic [    NUM_CTX-1:0] i_idle,
    output logic [    NUM_CTX-1:0] o_ready,
    // flush
    output logic [    NUM_CTX-1:0] o_flush_wait,
    output logic                   o_finish,
    output logic [      CTX_W-1:0] o_finish_ctx,
    output logic                   o_lab_valid,
    output logic [      CTX_W-1:0] o_lab_ctx,
    output logic [    NUM_CTX-1:0] o_ctx_busy
);

  // A reservation of up to a group's words adds at most two pages
  localparam int MAX_NEW_PAGES = 2;
  localparam int NEW_PAGES_W = $clog2(MAX_NEW_PAGES + 1);
  localparam int RSV_SUM_W = EGR_LIMIT_W + CTX_W + 1;
  localparam int AVAIL_MAX = 2 ** EGR_AVAIL_W - 1;
  localparam int AVAIL_PAGES = AVAIL_MAX / EGR_PAGE_WORDS + 1;

  // Reservation
  logic                   reserve;
  logic [      CTX_W-1:0] rsv_ctx;
  logic [    NUM_CTX-1:0] rsv_here;
  logic [    NUM_CTX-1:0] rsv_fits;
  logic [NEW_PAGES_W-1:0] rsv_new_pages  [NUM_CTX];
  logic [ EGR_SLOT_W-1:0] rsv_final_slot [NUM_CTX];
  logic [NEW_PAGES_W-1:0] take_rsv       [NUM_CTX];
  logic [NEW_PAGES_W-1:0] take_shared    [NUM_CTX];
  logic [ EGR_SLOT_W-1:0] rsv_slot_r     [NUM_CTX];
  logic                   grow;
  logic [NEW_PAGES_W-1:0] grow_pages;
  logic [NEW_PAGES_W-1:0] grow_shared;
  logic                   alloc;
  logic [NEW_PAGES_W-1:0] alloc_left_r;
  logic [      CTX_W-1:0] alloc_ctx_r;

  // Space accounting
  logic [EGR_PAGES_W-1:0] held_rsv_r     [NUM_CTX];
  logic [EGR_PAGES_W-1:0] held_shared_r  [NUM_CTX];
  logic [EGR_WORDS_W-1:0] words_rsv_r    [NUM_CTX];
  logic [EGR_WORDS_W-1:0] ready_r        [NUM_CTX];
  logic [EGR_PAGES_W-1:0] shared_used_r;
  logic [  RSV_SUM_W-1:0] rsv_sum;
  logic [EGR_PAGES_W-1:0] shared_total_r;
  logic [EGR_PAGES_W-1:0] shared_free;
  logic                   free_shared;
  logic [EGR_PAGES_W-1:0] finish_shared;
  logic [EGR_AVAIL_W-1:0] avail_r        [NUM_CTX];

  // Flush
  logic [    NUM_CTX-1:0] flush_wait_r;
  logic [    NUM_CTX-1:0] lab_wait_r;
  logic [    NUM_CTX-1:0] finish_ready;
  logic                   finish;
  logic [      CTX_W-1:0] finish_ctx;
  logic                   lab_send;
  logic [      CTX_W-1:0] lab_ctx;
  logic                   lab_valid_r;
  logic [      CTX_W-1:0] lab_ctx_r;

  // Reservation takes the open page's words first, then whole new pages.
  // Every context works out its own take from the request words, and only
  // the one-hot select follows i_rsv_ctx, which arrives late in the cycle.
  assign rsv_ctx = i_rsv_ctx;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      logic [EGR_SLOT_W-1:0] left;
      logic [ EGR_GRP_W-1:0] over;
      logic                  two;
      logic                  rsv_one;
      logic                  rsv_two;
      left = EGR_PAGE_END - rsv_slot_r[ctx];
      over = i_rsv_words - EGR_GRP_W'(left);
      two = over > EGR_GRP_W'(EGR_PAGE_WORDS);
      rsv_one = (EGR_PAGES_W + 1)'(i_egr_rsv[ctx]) > (EGR_PAGES_W + 1)'(held_rsv_r[ctx]);
      rsv_two = (EGR_PAGES_W + 1)'(i_egr_rsv[ctx]) > (EGR_PAGES_W + 1)'(held_rsv_r[ctx]) + 1'b1;
      rsv_here[ctx] = i_rsv && i_rsv_ctx == CTX_W'(ctx) && !i_ctx_flush[ctx] && !flush_wait_r[ctx];
      rsv_fits[ctx] = EGR_SLOT_W'(i_rsv_words) <= left;
      rsv_new_pages[ctx] = two ? NEW_PAGES_W'(MAX_NEW_PAGES) : NEW_PAGES_W'(1);
      rsv_final_slot[ctx] = two ? EGR_SLOT_W'(over - EGR_GRP_W'(EGR_PAGE_WORDS)) :
          EGR_SLOT_W'(over);
      take_rsv[ctx] = (two && rsv_two) ? NEW_PAGES_W'(MAX_NEW_PAGES) : NEW_PAGES_W'(rsv_one);
      take_shared[ctx] = rsv_new_pages[ctx] - take_rsv[ctx];
    end
  end

  always_comb begin
    reserve = 1'b0;
    grow = 1'b0;
    grow_pages = '0;
    grow_shared = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      reserve = reserve | rsv_here[ctx];
      if (rsv_here[ctx] && !rsv_fits[ctx]) begin
        grow = 1'b1;
        grow_pages = grow_pages | rsv_new_pages[ctx];
        grow_shared = grow_shared | take_shared[ctx];
      end
    end
  end

  // End of the reserved words in the newest page
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        rsv_slot_r[ctx] <= EGR_PAGE_END;
      end
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (finish && finish_ctx == CTX_W'(ctx)) begin
          rsv_slot_r[ctx] <= EGR_PAGE_END;
        end else if (rsv_here[ctx]) begin
          rsv_slot_r[ctx] <= rsv_fits[ctx] ? rsv_slot_r[ctx] + EGR_SLOT_W'(i_rsv_words) :
              rsv_final_slot[ctx];
        end
      end
    end
  end

  // Pages are taken from the pool over the next one or two cycles. The
  // accounting below already counts them, and no word goes there before
  // the group has passed the pipeline.
  assign alloc = alloc_left_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_left_r <= '0;
    end else if (grow) begin
      alloc_left_r <= grow_pages;
    end else if (alloc) begin
      alloc_left_r <= alloc_left_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grow) begin
      alloc_ctx_r <= rsv_ctx;
    end
  end

  assign o_alloc = alloc;
  assign o_alloc_ctx = alloc_ctx_r;

  // Space accounting. A freed page goes back as a shared page first.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shared_used_r <= '0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        held_rsv_r[ctx]    <= '0;
        held_shared_r[ctx] <= '0;
        words_rsv_r[ctx]   <= '0;
        ready_r[ctx]       <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        logic grow_here;
        logic free_here;
        logic free_shared_here;
        grow_here = rsv_here[ctx] && !rsv_fits[ctx];
        free_here = i_page_free && i_release_ctx == CTX_W'(ctx);
        free_shared_here = free_here && held_shared_r[ctx] != '0;

        if (finish && finish_ctx == CTX_W'(ctx)) begin
          held_rsv_r[ctx]    <= '0;
          held_shared_r[ctx] <= '0;
          words_rsv_r[ctx]   <= '0;
          ready_r[ctx]       <= '0;
        end else begin
          held_rsv_r[ctx] <= held_rsv_r[ctx] + (grow_here ? EGR_PAGES_W'(take_rsv[ctx]) : '0) -
              EGR_PAGES_W'(free_here && !free_shared_here);
          held_shared_r[ctx] <= held_shared_r[ctx] +
              (grow_here ? EGR_PAGES_W'(take_shared[ctx]) : '0) - EGR_PAGES_W'(free_shared_here);
          words_rsv_r[ctx] <= words_rsv_r[ctx] +
              (rsv_here[ctx] ? EGR_WORDS_W'(i_rsv_words) : '0) -
              EGR_WORDS_W'(i_release && i_release_ctx == CTX_W'(ctx));
          ready_r[ctx] <= ready_r[ctx] + EGR_WORDS_W'(i_write && i_write_ctx == CTX_W'(ctx)) -
              EGR_WORDS_W'(i_pick_done[ctx]);
        end
      end
      shared_used_r <= shared_used_r - finish_shared - EGR_PAGES_W'(free_shared) +
          EGR_PAGES_W'(grow_shared);
    end
  end

  // A flushed context neither frees nor reserves in the cycle it finishes,
  // since it has no beat in flight and takes no reservation.
  assign free_shared = i_page_free && held_shared_r[i_release_ctx] != '0 &&
      !(finish && finish_ctx == i_release_ctx);
  assign finish_shared = finish ? held_shared_r[finish_ctx] : '0;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      o_ready[ctx] = ready_r[ctx] != '0;
    end
  end

  // Shared pages are what the reserves leave of the pool
  always_comb begin
    rsv_sum = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      rsv_sum = rsv_sum + RSV_SUM_W'(i_egr_rsv[ctx]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shared_total_r <= '0;
    end else begin
      shared_total_r <= (rsv_sum < RSV_SUM_W'(EGR_PAGES)) ?
          EGR_PAGES_W'(RSV_SUM_W'(EGR_PAGES) - rsv_sum) : '0;
    end
  end

  assign shared_free = (shared_total_r > shared_used_r) ? shared_total_r - shared_used_r : '0;

  // Words a reservation can take now
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        avail_r[ctx] <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        logic [  EGR_PAGES_W:0] rsv_pages;
        logic [  EGR_PAGES_W:0] shared_pages;
        logic [EGR_PAGES_W+1:0] pages;
        logic [ EGR_SLOT_W-1:0] left;
        rsv_pages = ((EGR_PAGES_W + 1)'(i_egr_rsv[ctx]) > (EGR_PAGES_W + 1)'(held_rsv_r[ctx])) ?
            (EGR_PAGES_W + 1)'(i_egr_rsv[ctx]) - (EGR_PAGES_W + 1)'(held_rsv_r[ctx]) : '0;
        shared_pages =
            ((EGR_PAGES_W + 1)'(i_egr_ceil[ctx]) > (EGR_PAGES_W + 1)'(held_shared_r[ctx])) ?
            (EGR_PAGES_W + 1)'(i_egr_ceil[ctx]) - (EGR_PAGES_W + 1)'(held_shared_r[ctx]) : '0;
        if (shared_pages > (EGR_PAGES_W + 1)'(shared_free)) begin
          shared_pages = (EGR_PAGES_W + 1)'(shared_free);
        end
        pages = (EGR_PAGES_W + 2)'(rsv_pages) + (EGR_PAGES_W + 2)'(shared_pages);
        left  = EGR_PAGE_END - rsv_slot_r[ctx];
        if (pages >= (EGR_PAGES_W + 2)'(AVAIL_PAGES)) begin
          avail_r[ctx] <= EGR_AVAIL_W'(AVAIL_MAX);
        end else begin
          avail_r[ctx] <= EGR_AVAIL_W'(left) + EGR_AVAIL_W'(pages) * EGR_AVAIL_W'(EGR_PAGE_WORDS);
        end
      end
    end
  end

  assign o_words_avail = avail_r;

  // Once a flushed context has no beat left in flight, its pages go back
  // in one cycle, and the abort follows.
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      finish_ready[ctx] = flush_wait_r[ctx] && i_idle[ctx] &&
          !(alloc && alloc_ctx_r == CTX_W'(ctx));
    end
    finish = 1'b0;
    finish_ctx = '0;
    for (int ctx = NUM_CTX - 1; ctx >= 0; ctx--) begin
      if (finish_ready[ctx]) begin
        finish = 1'b1;
        finish_ctx = CTX_W'(ctx);
      end
    end
    lab_send = 1'b0;
    lab_ctx  = '0;
    for (int ctx = NUM_CTX - 1; ctx >= 0; ctx--) begin
      if (lab_wait_r[ctx]) begin
        lab_send = 1'b1;
        lab_ctx  = CTX_W'(ctx);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_wait_r <= '0;
      lab_wait_r   <= '0;
      lab_valid_r  <= 1'b0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (i_ctx_flush[ctx]) begin
          flush_wait_r[ctx] <= 1'b1;
        end else if (finish && finish_ctx == CTX_W'(ctx)) begin
          flush_wait_r[ctx] <= 1'b0;
        end
        if (finish && finish_ctx == CTX_W'(ctx)) begin
          lab_wait_r[ctx] <= 1'b1;
        end else if (lab_send && lab_ctx == CTX_W'(ctx)) begin
          lab_wait_r[ctx] <= 1'b0;
        end
      end
      lab_valid_r <= lab_send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lab_send) begin
      lab_ctx_r <= lab_ctx;
    end
  end

  assign o_flush_wait = flush_wait_r;
  assign o_finish = finish;
  assign o_finish_ctx = finish_ctx;
  assign o_lab_valid = lab_valid_r && i_rst_n;
  assign o_lab_ctx = lab_ctx_r;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      o_ctx_busy[ctx] = words_rsv_r[ctx] != '0 || flush_wait_r[ctx] || lab_wait_r[ctx];
    end
  end

`ifndef SYNTHESIS
  // Words written and not yet released, reserve pages not yet taken
  logic [EGR_WORDS_W-1:0] words_written_r[NUM_CTX];
  logic [EGR_PAGES_W+CTX_W:0] rsv_pages_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        words_written_r[ctx] <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (finish && finish_ctx == CTX_W'(ctx)) begin
          words_written_r[ctx] <= '0;
        end else begin
          words_written_r[ctx] <= words_written_r[ctx] +
              EGR_WORDS_W'(i_write && i_write_ctx == CTX_W'(ctx)) -
              EGR_WORDS_W'(i_release && i_release_ctx == CTX_W'(ctx));
        end
      end
    end
  end

  always_comb begin
    rsv_pages_open = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (EGR_PAGES_W'(i_egr_rsv[ctx]) > held_rsv_r[ctx]) begin
        rsv_pages_open = rsv_pages_open +
            (EGR_PAGES_W + CTX_W + 1)'(EGR_PAGES_W'(i_egr_rsv[ctx]) - held_rsv_r[ctx]);
      end
    end
  end

  // Words whose every beat was picked and that are not released yet, counted
  // a cycle after the pick like the beats in flight. The beat buffer bounds
  // them well below the counter's range.
  localparam int UNRELEASED_W = 4;

  logic [UNRELEASED_W-1:0] unreleased_r[NUM_CTX];
  logic [     NUM_CTX-1:0] pick_done_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_done_q <= '0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        unreleased_r[ctx] <= '0;
      end
    end else begin
      pick_done_q <= i_pick_done;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        unreleased_r[ctx] <= unreleased_r[ctx] + UNRELEASED_W'(pick_done_q[ctx]) -
            UNRELEASED_W'(i_release && i_release_ctx == CTX_W'(ctx));
      end
    end
  end

  // Reserves change only while their contexts are disabled, and the shared
  // total follows one cycle later, so the pool check skips that cycle.
  logic [  RSV_SUM_W-1:0] rsv_sum_q;
  logic [EGR_LIMIT_W-1:0] egr_rsv_q [NUM_CTX];

  always_ff @(posedge i_clk) begin
    rsv_sum_q <= rsv_sum;
    egr_rsv_q <= i_egr_rsv;
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_check
    a_release_after_pick :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_release && i_release_ctx == CTX_W'(ctx)) |-> unreleased_r[ctx] != '0);
    a_release_every_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_idle[ctx] |-> unreleased_r[ctx] == '0);
    a_words_used_within_reserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        words_written_r[ctx] <= words_rsv_r[ctx]);
    a_ready_within_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r[ctx] <= words_written_r[ctx]);
    a_reserve_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(held_rsv_r[ctx]) <= int'(i_egr_rsv[ctx]));
    a_ceiling_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(held_shared_r[ctx]) <= int'(i_egr_ceil[ctx]));
    a_reserve_changes_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_egr_rsv[ctx] != egr_rsv_q[ctx] |->
        held_rsv_r[ctx] == '0 && held_shared_r[ctx] == '0 && words_rsv_r[ctx] == '0);
  end

  a_reserve_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reserve |-> i_rsv_words != '0 && EGR_AVAIL_W'(i_rsv_words) <= avail_r[rsv_ctx]);
  a_reserve_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsv |=> !i_rsv ##1 !i_rsv ##1 !i_rsv);
  a_alloc_done_before_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserve |-> !alloc);
  a_alloc_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> i_pool_valid);
  a_pool_covers_entitlement :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsv_sum == rsv_sum_q |->
      int'(i_pool_free_count) >= int'(alloc_left_r) + int'(rsv_pages_open) + int'(shared_free));
  a_reserves_fit_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsv_sum <= RSV_SUM_W'(EGR_PAGES));
  a_no_lab_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_lab_valid);
`endif

endmodule
