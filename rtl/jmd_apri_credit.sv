// A priori credit accounting and its credit sideband.
//
// One credit is one beat. Each context holds its reserve of six pages and the
// shared pages granted to it, and we keep its unspent credit so that credits
// plus stored beats never exceed that space. A freed page is credited back
// while the unspent credit stays within the reserve, and otherwise returns to
// the shared pool. Messages and clears wait per context and leave one a cycle.
module jmd_apri_credit
  import jmd_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  ctx_state_e                i_ctx_state    [NUM_CTX],
    input  logic       [ NUM_CTX-1:0] i_ctx_enable,
    input  logic       [ NUM_CTX-1:0] i_ctx_flush,
    input  logic       [         7:0] i_apr_ceil     [NUM_CTX],
    input  logic                      i_consume,
    input  logic       [   CTX_W-1:0] i_consume_ctx,
    input  logic                      i_page_free,
    input  logic       [   CTX_W-1:0] i_page_free_ctx,
    output logic       [ NUM_CTX-1:0] o_credit_avail,
    output logic                      o_acr_valid,
    output logic       [   CTX_W-1:0] o_acr_ctx,
    output logic       [CREDIT_W-1:0] o_acr_count,
    output logic                      o_acr_clear,
    output logic       [ NUM_CTX-1:0] o_busy,
    output logic       [         7:0] o_free_pages
);

  localparam int PAGE_CREDITS = 2 * APR_PAGE_WORDS;
  localparam int RESERVE_CREDITS = APR_RSV_PAGES * PAGE_CREDITS;
  localparam int UNSPENT_W = $clog2(RESERVE_CREDITS + 1);
  localparam int SHARED_W = $clog2(APR_SHARED_PAGES + 1);
  localparam int SUM_W = SHARED_W + CTX_W;

  logic [UNSPENT_W-1:0] unspent_r          [NUM_CTX];
  logic [ SHARED_W-1:0] shared_r           [NUM_CTX];
  logic [ CREDIT_W-1:0] pending_r          [NUM_CTX];
  logic [  NUM_CTX-1:0] clear_r;
  logic [  NUM_CTX-1:0] live_r;
  logic [    SUM_W-1:0] shared_used;
  logic                 shared_left;
  logic [  NUM_CTX-1:0] grant_req;
  logic [  NUM_CTX-1:0] grant;
  logic                 grant_valid;
  logic [    CTX_W-1:0] grant_idx;
  logic                 unused_grant_index;
  logic [  NUM_CTX-1:0] message_req;
  logic [  NUM_CTX-1:0] message_grant;
  logic                 message_valid;
  logic [    CTX_W-1:0] message_idx;
  logic [  NUM_CTX-1:0] credit_back;
  logic [  NUM_CTX-1:0] shared_back;

  logic                 acr_valid_r;
  logic [    CTX_W-1:0] acr_ctx_r;
  logic [ CREDIT_W-1:0] acr_count_r;
  logic                 acr_clear_r;

  if (RESERVE_CREDITS > (1 << CREDIT_W) - 1) begin : g_bad_reserve
    $error("jmd_apri_credit: the reserve must fit one credit message");
  end

  // Shared pool use
  always_comb begin
    shared_used = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      shared_used = shared_used + SUM_W'(shared_r[ctx]);
    end
  end

  assign shared_left  = shared_used < SUM_W'(APR_SHARED_PAGES);
  assign o_free_pages = 8'(SUM_W'(APR_SHARED_PAGES) - shared_used);

  // Freed pages refill the reserve first
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      logic [UNSPENT_W+1:0] after_free;
      after_free = (UNSPENT_W + 2)'(unspent_r[ctx]) + (UNSPENT_W + 2)'(PAGE_CREDITS) -
          (UNSPENT_W + 2)'(i_consume && i_consume_ctx == CTX_W'(ctx));
      credit_back[ctx] = i_page_free && i_page_free_ctx == CTX_W'(ctx) &&
          (after_free <= (UNSPENT_W + 2)'(RESERVE_CREDITS));
      shared_back[ctx] = i_page_free && i_page_free_ctx == CTX_W'(ctx) && !credit_back[ctx];
    end
  end

  // Shared page grants
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      grant_req[ctx] = (i_ctx_state[ctx] == CTX_RUNNING || i_ctx_state[ctx] == CTX_DRAINING) &&
          unspent_r[ctx] < UNSPENT_W'(PAGE_CREDITS) &&
          8'(shared_r[ctx]) < i_apr_ceil[ctx] && shared_left &&
          !(i_page_free && i_page_free_ctx == CTX_W'(ctx)) &&
          live_r[ctx] && !i_ctx_flush[ctx] && !i_ctx_enable[ctx];
    end
  end

  jmd_rr_arb #(
      .N(NUM_CTX)
  ) u_grant_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (grant_req),
      .i_advance    (1'b1),
      .o_grant      (grant),
      .o_grant_idx  (grant_idx),
      .o_grant_valid(grant_valid)
  );

  // Grants are applied from the one-hot vector
  assign unused_grant_index = ^{grant_valid, grant_idx};

  // Messages, a clear ahead of any later grant of the same context
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      message_req[ctx] = clear_r[ctx] || (pending_r[ctx] != '0);
    end
  end

  jmd_rr_arb #(
      .N(NUM_CTX)
  ) u_message_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (message_req),
      .i_advance    (1'b1),
      .o_grant      (message_grant),
      .o_grant_idx  (message_idx),
      .o_grant_valid(message_valid)
  );

  // A context takes shared pages from its enable to its flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= (live_r | i_ctx_enable) & ~i_ctx_flush;
    end
  end

  // Per-context counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        unspent_r[ctx] <= '0;
        shared_r[ctx]  <= '0;
        pending_r[ctx] <= '0;
      end
      clear_r <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        logic sent;
        sent = message_grant[ctx] && !clear_r[ctx];
        if (i_ctx_flush[ctx]) begin
          unspent_r[ctx] <= '0;
          shared_r[ctx]  <= '0;
          pending_r[ctx] <= '0;
          clear_r[ctx]   <= 1'b1;
        end else if (i_ctx_enable[ctx]) begin
          unspent_r[ctx] <= UNSPENT_W'(RESERVE_CREDITS);
          shared_r[ctx]  <= '0;
          pending_r[ctx] <= (sent ? '0 : pending_r[ctx]) + CREDIT_W'(RESERVE_CREDITS);
          if (message_grant[ctx]) begin
            clear_r[ctx] <= 1'b0;
          end
        end else begin
          unspent_r[ctx] <= unspent_r[ctx] -
              UNSPENT_W'(i_consume && i_consume_ctx == CTX_W'(ctx)) +
              (credit_back[ctx] ? UNSPENT_W'(PAGE_CREDITS) : '0) +
              (grant[ctx] ? UNSPENT_W'(PAGE_CREDITS) : '0);
          shared_r[ctx] <= shared_r[ctx] + SHARED_W'(grant[ctx]) - SHARED_W'(shared_back[ctx]);
          pending_r[ctx] <= (sent ? '0 : pending_r[ctx]) +
              (credit_back[ctx] ? CREDIT_W'(PAGE_CREDITS) : '0) +
              (grant[ctx] ? CREDIT_W'(PAGE_CREDITS) : '0);
          if (message_grant[ctx]) begin
            clear_r[ctx] <= 1'b0;
          end
        end
      end
    end
  end

  // Sideband
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acr_valid_r <= 1'b0;
    end else begin
      acr_valid_r <= message_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (message_valid) begin
      acr_ctx_r   <= message_idx;
      acr_clear_r <= clear_r[message_idx];
      acr_count_r <= clear_r[message_idx] ? '0 : pending_r[message_idx];
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      o_credit_avail[ctx] = unspent_r[ctx] != '0;
    end
  end

  assign o_acr_valid = acr_valid_r && i_rst_n;
  assign o_acr_ctx   = acr_ctx_r;
  assign o_acr_count = acr_count_r;
  assign o_acr_clear = acr_clear_r;
  assign o_busy      = clear_r;

`ifndef SYNTHESIS
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_check
    a_unspent_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        unspent_r[ctx] <= UNSPENT_W'(RESERVE_CREDITS));
    a_consume_with_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_consume && i_consume_ctx == CTX_W'(ctx)) |-> unspent_r[ctx] != '0);
    a_shared_back_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        shared_back[ctx] |-> shared_r[ctx] != '0);
  end

  a_shared_within_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared_used <= SUM_W'(APR_SHARED_PAGES));
  a_no_message_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_acr_valid);
  a_clear_message_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_acr_valid && o_acr_clear) |-> o_acr_count == '0);
  a_credit_message_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_acr_valid && !o_acr_clear) |-> o_acr_count != '0);
`endif

endmodule
