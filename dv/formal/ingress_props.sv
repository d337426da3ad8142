// Formal harness of the page handling of jmd_ingress
module ingress_props
  import jmd_pkg::*;
#(
    parameter bit CHAIN = 1'b1
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_smp_tvalid,
    input logic       [SMP_DATA_W-1:0] i_smp_tdata,
    input logic       [     CTX_W-1:0] i_smp_tdest,
    input logic       [           1:0] i_smp_tuser,
    input logic                        i_smp_tlast,
    input logic                        i_grp_take,
    input logic       [     CTX_W-1:0] i_grp_take_ctx,
    input logic                        i_rd_valid,
    input vec_tag_t                    i_rd_tag,
    input ctx_state_e                  i_ctx_state   [NUM_CTX],
    input logic       [   NUM_CTX-1:0] i_ctx_enable,
    input logic       [   NUM_CTX-1:0] i_ctx_flush,
    input logic       [           7:0] i_smp_ceil    [NUM_CTX]
);

  localparam int PAGES = SMP_PAGES;
  localparam int PAGE_W = SMP_PAGE_W;
  localparam int SLOT_W = $clog2(SMP_PAGE_WORDS) + 1;
  localparam int ORDER_W = PAGE_W + 1;
  localparam int COUNT_W = $clog2(PAGES + 1);
  localparam int UNREAD_W = $clog2(SMP_WORDS + 1) + 1;
  localparam int RESERVE_CREDITS = SMP_RSV_PAGES * SMP_PAGE_WORDS;
  localparam int CREDIT_SUM_W = $clog2(RESERVE_CREDITS + 1) + 1;
  localparam int FREE_DELAY = 3;
  localparam logic [SLOT_W-1:0] PAGE_END = SLOT_W'(SMP_PAGE_WORDS);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SMP_PAGE_WORDS - 1);

  // verilator lint_off PROCASSINIT
  logic                       init_r = 1'b1;
  // verilator lint_on PROCASSINIT
  logic                       unused;
  logic                       scr_valid;
  logic      [     CTX_W-1:0] scr_ctx;
  logic      [  CREDIT_W-1:0] scr_count;
  logic                       scr_clear;
  logic      [   NUM_CTX-1:0] grp_valid;
  // verilator lint_off UNUSEDSIGNAL
  grp_desc_t                  grp_desc      [               NUM_CTX];
  // verilator lint_on UNUSEDSIGNAL
  logic                       vec_valid;
  vec_tag_t                   vec_tag;
  logic      [SMP_WORD_W-1:0] vec_data;
  logic      [   NUM_CTX-1:0] ctx_busy;
  logic                       smp_tready;
  logic                       stat_drop;
  logic                       stat_proto;
  logic      [     CTX_W-1:0] stat_ctx;

  // Pool traffic of the unit
  logic                       alloc;
  logic      [    PAGE_W-1:0] alloc_page;
  logic      [     CTX_W-1:0] alloc_ctx;
  logic                       free;
  logic      [    PAGE_W-1:0] free_page;
  logic      [     CTX_W-1:0] free_ctx;
  logic                       flush;
  logic      [     CTX_W-1:0] flush_ctx;

  // Shadow of the pages the unit holds
  logic      [     PAGES-1:0] held_r;
  logic      [     CTX_W-1:0] owner_r       [                 PAGES];
  logic      [   ORDER_W-1:0] seq_r         [                 PAGES];
  logic      [    PAGE_W-1:0] place_page_r  [NUM_CTX * 2 ** ORDER_W];
  logic      [     PAGES-1:0] in_flight;
  logic      [   COUNT_W-1:0] pages_r       [               NUM_CTX];
  logic      [   COUNT_W-1:0] owned_count   [               NUM_CTX];
  logic      [          15:0] pages_total;
  logic      [     PAGES-1:0] mine;
  logic      [   NUM_CTX-1:0] free_pending;
  logic      [   ORDER_W-1:0] first_seq     [               NUM_CTX];
  logic      [   ORDER_W-1:0] length        [               NUM_CTX];
  logic      [  UNREAD_W-1:0] unread_r      [               NUM_CTX];
  logic      [           1:0] read_gap_r;
  logic      [   NUM_CTX-1:0] enabled_r;

  jmd_ingress u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_smp_tvalid  (i_smp_tvalid),
      .o_smp_tready  (smp_tready),
      .i_smp_tdata   (i_smp_tdata),
      .i_smp_tdest   (i_smp_tdest),
      .i_smp_tuser   (i_smp_tuser),
      .i_smp_tlast   (i_smp_tlast),
      .o_scr_valid   (scr_valid),
      .o_scr_ctx     (scr_ctx),
      .o_scr_count   (scr_count),
      .o_scr_clear   (scr_clear),
      .o_grp_valid   (grp_valid),
      .o_grp_desc    (grp_desc),
      .i_grp_take    (i_grp_take),
      .i_grp_take_ctx(i_grp_take_ctx),
      .i_rd_valid    (i_rd_valid),
      .i_rd_tag      (i_rd_tag),
      .o_vec_valid   (vec_valid),
      .o_vec_tag     (vec_tag),
      .o_vec_data    (vec_data),
      .i_ctx_state   (i_ctx_state),
      .i_ctx_enable  (i_ctx_enable),
      .i_ctx_flush   (i_ctx_flush),
      .o_ctx_busy    (ctx_busy),
      .i_smp_ceil    (i_smp_ceil),
      .o_stat_drop   (stat_drop),
      .o_stat_proto  (stat_proto),
      .o_stat_ctx    (stat_ctx)
  );

  assign unused = ^{scr_valid, scr_ctx, scr_count, scr_clear, grp_valid, vec_valid, vec_tag,
                    vec_data, smp_tready, stat_drop, stat_proto, stat_ctx};

  assign alloc = u_dut.alloc;
  assign alloc_page = u_dut.pool_page;
  assign alloc_ctx = u_dut.vec_ctx;
  assign free = u_dut.page_free;
  assign free_page = u_dut.page_free_page;
  assign free_ctx = u_dut.page_free_ctx;
  assign flush = u_dut.pool_flush;
  assign flush_ctx = u_dut.pool_flush_ctx;

  // Reset in the first cycle
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Vectors stored and not yet read, and the spacing of reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_gap_r <= 2'd3;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        unread_r[ctx] <= '0;
      end
    end else begin
      if (i_rd_valid) begin
        read_gap_r <= '0;
      end else if (read_gap_r != 2'd3) begin
        read_gap_r <= read_gap_r + 1'b1;
      end
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (i_ctx_flush[ctx]) begin
          unread_r[ctx] <= '0;
        end else begin
          unread_r[ctx] <= unread_r[ctx] +
              UNREAD_W'(u_dut.store && u_dut.vec_ctx == CTX_W'(ctx)) -
              UNREAD_W'(i_rd_valid && i_rd_tag.ctx == CTX_W'(ctx));
        end
      end
    end
  end

  // Contexts enabled since their last flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enabled_r <= '0;
    end else begin
      enabled_r <= (enabled_r | i_ctx_enable) & ~i_ctx_flush;
    end
  end

  // Users of the unit
  // m_read_spacing: jmd_sched spaces reads at least four cycles apart.
  // m_read_stored: jmd_sched reads only vectors of groups it has taken, and
  // we assume the weaker rule that it reads only vectors stored and not yet
  // read since the context's last flush.
  // m_enable_idle: jmd_ctx enables a context only from DISABLED, which it
  // enters once the busy flags have fallen, and never in the cycle of its
  // flush.
  // m_enable_flushed: a context leaves DISABLED only by its enable and
  // comes back to it only after its flush, so jmd_ctx never enables a
  // context twice without a flush in between.
  // m_alloc_offered is no rule of the users. It stands for the credit
  // accounting, which should leave a page in the pool whenever one is taken
  // (a_alloc_ready in simulation) and is not proved here.
  always_comb begin
    if (i_rst_n) begin
      m_read_spacing : assume (!i_rd_valid || read_gap_r == 2'd3);
      m_read_stored : assume (!i_rd_valid || unread_r[i_rd_tag.ctx] != '0);
      m_alloc_offered : assume (!CHAIN || !alloc || u_dut.pool_valid);
    end
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_enable
    always_comb begin
      if (i_rst_n) begin
        m_enable_idle : assume (!i_ctx_enable[ctx] || (!ctx_busy[ctx] && !i_ctx_flush[ctx]));
        m_enable_flushed : assume (!i_ctx_enable[ctx] || !enabled_r[ctx]);
      end
    end
  end

  // Shadow of the pool traffic
  page_shadow #(
      .PAGES   (PAGES),
      .CONTEXTS(NUM_CTX)
  ) u_shadow (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc      (alloc),
      .i_alloc_page (alloc_page),
      .i_alloc_ctx  (alloc_ctx),
      .i_free       (free),
      .i_free_page  (free_page),
      .i_free_ctx   (free_ctx),
      .i_flush      (flush),
      .i_flush_ctx  (flush_ctx),
      .i_chain_valid(u_dut.wr_valid_r),
      .i_last_page  (u_dut.wr_page_r),
      .i_in_flight  (in_flight),
      .o_held       (held_r),
      .o_owner      (owner_r),
      .o_seq        (seq_r),
      .o_place_page (place_page_r),
      .o_mine       (mine),
      .o_pages      (pages_r),
      .o_owned_count(owned_count),
      .o_pages_total(pages_total)
  );

  // Pages whose free is in the delay line
  always_comb begin
    in_flight = '0;
    free_pending = '0;
    for (int stage = 0; stage < FREE_DELAY; stage++) begin
      if (u_dut.free_valid_r[stage]) begin
        in_flight[u_dut.free_page_r[stage]]   = 1'b1;
        free_pending[u_dut.free_ctx_r[stage]] = 1'b1;
      end
    end
  end

  // Properties. The two pool rules on flushes need no chain invariants, so
  // a task without CHAIN proves them alone.
  always_comb begin
    if (i_rst_n) begin
      p_free_not_flushed : assert (!(free && flush && free_ctx == flush_ctx));
      p_flush_no_alloc : assert (!(flush && alloc && alloc_ctx == flush_ctx));
    end
  end

  // Invariant for the credit proof: only a partial vector holds a credit
  if (!CHAIN) begin : g_partial
    always_comb begin
      if (i_rst_n) begin
        h_held_partial : assert (!u_dut.u_rx.pending_stored_r || u_dut.u_rx.pending_r);
      end
    end
  end

  if (CHAIN) begin : g_owner
    always_comb begin
      if (i_rst_n) begin
        p_free_held : assert (!free || held_r[free_page]);
        p_free_owner : assert (!free || owner_r[free_page] == free_ctx);
        p_free_not_taken : assert (!(free && alloc && free_page == alloc_page));
        p_alloc_not_held : assert (!alloc || !held_r[alloc_page]);
      end
    end
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
    logic live;
    logic waiting;

    assign live = u_dut.wr_valid_r[ctx];
    assign waiting = u_dut.flush_wait_r[ctx];
    assign first_seq[ctx] = seq_r[u_dut.rd_page_r[ctx]];
    assign length[ctx] = seq_r[u_dut.wr_page_r[ctx]] - first_seq[ctx];

    // A context waiting for its pool flush stores and frees nothing
    always_comb begin
      if (i_rst_n) begin
        h_waiting : assert (!waiting || (!live && unread_r[ctx] == '0 && !free_pending[ctx]));
      end
    end

    // m_waiting_quiet is no rule of the users either. The chain task cuts the
    // receiver and the credit unit and takes as given what h_waiting_quiet
    // proves of them in the rules task, at the reduced build's sizes: a
    // context waiting for its pool flush has no stored vector on its way.
    if (CHAIN) begin : g_quiet
      always_comb begin
        if (i_rst_n) begin
          m_waiting_quiet :
          assume (!waiting || !(u_dut.vec_valid && u_dut.vec_stored && u_dut.vec_ctx == CTX_W'(ctx)));
        end
      end
    end else begin : g_quiet
      always_comb begin
        if (i_rst_n) begin
          h_waiting_quiet :
          assert (!waiting || (u_dut.u_credit.unspent_r[ctx] == '0 &&
              !u_dut.u_credit.live_r[ctx] &&
              !(u_dut.u_rx.pending_r && u_dut.u_rx.pending_stored_r &&
                u_dut.u_rx.pending_ctx_r == CTX_W'(ctx)) &&
              !(u_dut.vec_valid && u_dut.vec_stored && u_dut.vec_ctx == CTX_W'(ctx))));
        end
      end
    end

    // Sample credits of the context. The rules task alone checks them,
    // because the chain task cuts the credit unit off the receiver.
    if (!CHAIN) begin : g_credit
      logic                    held;
      logic [CREDIT_SUM_W-1:0] unspent;

      assign held = u_dut.u_rx.pending_stored_r && u_dut.u_rx.pending_ctx_r == CTX_W'(ctx);
      assign unspent = CREDIT_SUM_W'(u_dut.u_credit.unspent_r[ctx]);

      // A partial vector that took a credit can still give it back through
      // a protocol error, so its credit counts against the reserve
      always_comb begin
        if (i_rst_n) begin
          p_unspent_reserve : assert (unspent <= CREDIT_SUM_W'(RESERVE_CREDITS));
          p_credit_reserve :
          assert (unspent + CREDIT_SUM_W'(held) <= CREDIT_SUM_W'(RESERVE_CREDITS));
        end
      end

      // Invariant for the induction: between its flush and its next enable a
      // context has no credit, takes no shared page and has nothing stored,
      // on its way to the RAM or waiting to be freed
      always_comb begin
        if (i_rst_n) begin
          h_idle_credit :
          assert (enabled_r[ctx] || (unspent == '0 && !u_dut.u_credit.live_r[ctx] && !held &&
              unread_r[ctx] == '0 && !free_pending[ctx] &&
              !(u_dut.vec_valid && u_dut.vec_stored && u_dut.vec_ctx == CTX_W'(ctx))));
        end
      end
    end

    // A context whose vectors were all read holds at most its open page,
    // unless a free is on its way or its flush is waiting for the pool.
    if (CHAIN) begin : g_chain
      always_comb begin
        if (i_rst_n) begin
          p_drained :
          assert (unread_r[ctx] != '0 || free_pending[ctx] || waiting ||
              pages_r[ctx] <= COUNT_W'(1));
        end
      end

      // Chain invariants for the induction
      always_comb begin
        if (i_rst_n) begin
          h_live : assert (live == (u_dut.rd_slot_r[ctx] != PAGE_END));
          h_slots :
          assert (!live || (u_dut.wr_slot_r[ctx] != '0 &&
            u_dut.wr_slot_r[ctx] <= PAGE_END && u_dut.rd_slot_r[ctx] <= LAST_SLOT));
          h_unread :
          assert (unread_r[ctx] <= UNREAD_W'(SMP_WORDS) && (live ?
            unread_r[ctx] == UNREAD_W'(length[ctx]) * UNREAD_W'(SMP_PAGE_WORDS) +
            UNREAD_W'(u_dut.wr_slot_r[ctx]) - UNREAD_W'(u_dut.rd_slot_r[ctx]) :
            unread_r[ctx] == '0));
          h_ends :
          assert (!live || (mine[u_dut.rd_page_r[ctx]] && mine[u_dut.wr_page_r[ctx]] &&
            owner_r[u_dut.rd_page_r[ctx]] == CTX_W'(ctx) &&
            owner_r[u_dut.wr_page_r[ctx]] == CTX_W'(ctx)));
          h_pages :
          assert (waiting || pages_r[ctx] ==
            (live ? COUNT_W'(length[ctx]) + 1'b1 : '0) + COUNT_W'(free_pending[ctx]));
          h_pool_pages : assert (u_dut.u_pool.owner_count_r[ctx] == pages_r[ctx]);
          h_owned : assert (pages_r[ctx] == owned_count[ctx]);
        end
      end
    end
  end

  if (CHAIN) begin : g_chain_pages

    // Every page a context holds lies in its chain, is being freed, or waits
    // for the pool flush of the context. Written once per page, with the
    // context taken from the page's owner.
    for (genvar page = 0; page < PAGES; page++) begin : g_page
      logic [  CTX_W-1:0] ctx;
      logic [ORDER_W-1:0] place;
      logic [ PAGE_W-1:0] next;

      assign ctx   = owner_r[page];
      assign place = seq_r[page] - first_seq[ctx];
      assign next  = u_dut.link_r[page];

      always_comb begin
        if (i_rst_n) begin
          p_page_reachable :
          assert (!mine[page] || u_dut.flush_wait_r[ctx] || (u_dut.wr_valid_r[ctx] &&
            place <= length[ctx]));
          h_link :
          assert (!mine[page] || !u_dut.wr_valid_r[ctx] || place >= length[ctx] ||
            (held_r[next] && !in_flight[next] && owner_r[next] == ctx &&
             seq_r[next] == seq_r[page] + 1'b1));
        end
      end
    end

    // No two pages of one chain share a place
    for (genvar page = 0; page < PAGES; page++) begin : g_unique
      always_comb begin
        if (i_rst_n) begin
          h_unique :
          assert (!mine[page] || u_dut.flush_wait_r[owner_r[page]] ||
                place_page_r[{owner_r[page], seq_r[page]}] == PAGE_W'(page));
        end
      end
    end

  end

  // Free delay line: one free at a time, of a page its context holds
  for (genvar stage = 0; stage < FREE_DELAY; stage++) begin : g_stage
    always_comb begin
      if (i_rst_n) begin
        h_free_stage :
        assert (!u_dut.free_valid_r[stage] || (read_gap_r == 2'(stage) &&
            !u_dut.flush_wait_r[u_dut.free_ctx_r[stage]]));
        h_in_flight :
        assert (!CHAIN || !u_dut.free_valid_r[stage] || (held_r[u_dut.free_page_r[stage]] &&
            owner_r[u_dut.free_page_r[stage]] == u_dut.free_ctx_r[stage]));
      end
    end
  end

  // Pool state follows the shadow
  if (CHAIN) begin : g_chain_pool
    for (genvar page = 0; page < PAGES; page++) begin : g_pool
      always_comb begin
        if (i_rst_n) begin
          h_pool_owner : assert (!held_r[page] || u_dut.u_pool.owner_r[page] == owner_r[page]);
        end
      end
    end

    always_comb begin
      if (i_rst_n) begin
        h_free_map : assert (u_dut.u_pool.free_r == ~held_r);
        h_free_count : assert (u_dut.u_pool.count_r == COUNT_W'($countones(u_dut.u_pool.free_r)));
        h_pool_count : assert (16'(u_dut.u_pool.count_r) + pages_total == 16'(PAGES));
        h_candidate :
        assert (!u_dut.u_pool.candidate_valid_r || u_dut.u_pool.free_r[u_dut.u_pool.candidate_r]);
      end
    end
  end

endmodule
