// jmd_egress against a scheduler, LLR sinks and a scoreboard of its own
module tb_pool_egress
  import jmd_pkg::*;
  import tb_pool_pkg::*;
#(
    parameter int CYCLES = 60000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int WORD_LLRS = EGR_WORD_W / LLR_W;
  localparam int GROUP_WORDS_MAX = (GROUP_MAX * LLR_PER_VEC + WORD_LLRS - 1) / WORD_LLRS;
  localparam int RESERVE_MIN = (GROUP_WORDS_MAX + EGR_PAGE_WORDS - 1) / EGR_PAGE_WORDS + 1;
  localparam int PIPE_DELAY = 24;
  localparam int CREDIT_AHEAD = 96;
  localparam int BUSY_LIMIT = 2000;
  localparam int WIND_DOWN = 40000;

  typedef enum int {
    PHASE_RUN,
    PHASE_DRAIN,
    PHASE_RESET,
    PHASE_FLUSH,
    PHASE_OFF
  } phase_e;

  typedef struct {
    int                                ctx;
    int                                len;
    int                                nt;
    mod_e                              mod;
    bit                                blk_last;
    logic [EPOCH_W-1:0]                epoch;
    int                                ready;
    logic [LLR_PER_VEC-1:0][LLR_W-1:0] llr[GROUP_MAX];
  } group_t;

  typedef struct {
    logic [LLR_DATA_W-1:0]   data;
    logic [LLR_PER_BEAT-1:0] keep;
    logic                    last;
  } beat_t;

  logic                         rst_n;
  logic                         valid;
  soft_vec_t                    vec;
  logic      [             5:0] words_avail  [NUM_CTX];
  logic                         rsv;
  logic      [       CTX_W-1:0] rsv_ctx;
  logic      [             4:0] rsv_words;
  logic                         llr_tvalid;
  logic                         llr_tready;
  logic      [  LLR_DATA_W-1:0] llr_tdata;
  logic      [LLR_PER_BEAT-1:0] llr_tkeep;
  logic                         llr_tlast;
  logic      [       CTX_W-1:0] llr_tid;
  logic                         lcr_valid;
  logic      [       CTX_W-1:0] lcr_ctx;
  logic      [    CREDIT_W-1:0] lcr_count;
  logic                         lab_valid;
  logic      [       CTX_W-1:0] lab_ctx;
  logic      [             7:0] egr_rsv      [NUM_CTX];
  logic      [             7:0] egr_ceil     [NUM_CTX];
  logic      [     EPOCH_W-1:0] ctx_epoch    [NUM_CTX];
  logic      [     NUM_CTX-1:0] ctx_flush;
  logic      [     NUM_CTX-1:0] ctx_busy;
  logic                         stat_vec;
  logic      [       CTX_W-1:0] stat_vec_ctx;
  logic                         stat_blk;
  logic      [       CTX_W-1:0] stat_blk_ctx;

  jmd_egress u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_valid       (valid),
      .i_vec         (vec),
      .o_words_avail (words_avail),
      .i_rsv         (rsv),
      .i_rsv_ctx     (rsv_ctx),
      .i_rsv_words   (rsv_words),
      .o_llr_tvalid  (llr_tvalid),
      .i_llr_tready  (llr_tready),
      .o_llr_tdata   (llr_tdata),
      .o_llr_tkeep   (llr_tkeep),
      .o_llr_tlast   (llr_tlast),
      .o_llr_tid     (llr_tid),
      .i_lcr_valid   (lcr_valid),
      .i_lcr_ctx     (lcr_ctx),
      .i_lcr_count   (lcr_count),
      .o_lab_valid   (lab_valid),
      .o_lab_ctx     (lab_ctx),
      .i_egr_rsv     (egr_rsv),
      .i_egr_ceil    (egr_ceil),
      .i_ctx_epoch   (ctx_epoch),
      .i_ctx_flush   (ctx_flush),
      .o_ctx_busy    (ctx_busy),
      .o_stat_vec    (stat_vec),
      .o_stat_vec_ctx(stat_vec_ctx),
      .o_stat_blk    (stat_blk),
      .o_stat_blk_ctx(stat_blk_ctx)
  );

  // Epochs follow on the falling edge, which the egress sees at the next
  // rising edge just as if they were driven there
  always_ff @(negedge i_clk) begin
    ctx_epoch <= epoch_now;
  end

  // Scoreboard
  tb_pool_random               rng;
  int                          cycle;
  int                          errors;
  bit                          traffic;
  phase_e                      phase         [NUM_CTX];
  int                          phase_since   [NUM_CTX];
  // block generator per context
  int                          block_left    [NUM_CTX];
  int                          block_nt      [NUM_CTX];
  mod_e                        block_mod     [NUM_CTX];
  logic          [  LLR_W-1:0] block_llrs    [NUM_CTX] [$];
  // expected beats per context
  beat_t                       expect_q      [NUM_CTX] [$];
  group_t                      issue_q       [      $];
  int                          issue_vector;
  int                          last_issue;
  int                          last_reserve;
  // sinks
  int                          granted       [NUM_CTX];
  int                          received      [NUM_CTX];
  bit                          withhold      [NUM_CTX];
  int                          withhold_since[NUM_CTX];
  bit                          trickle       [NUM_CTX];
  int                          trickle_since [NUM_CTX];
  bit                          ready_r;
  bit                          stalled_r;
  beat_t                       stalled_beat;
  logic          [  CTX_W-1:0] stalled_tid;
  bit                          lab_due       [NUM_CTX];
  // counts
  int                          vectors_sent  [NUM_CTX];
  int                          vectors_seen  [NUM_CTX];
  int                          blocks_left   [NUM_CTX];
  int                          blocks_seen   [NUM_CTX];
  int                          blocks_done   [NUM_CTX];
  logic          [NUM_CTX-1:0] flush_next;
  // epoch as the egress sees it from the next cycle on
  logic          [EPOCH_W-1:0] epoch_now     [NUM_CTX];
  int                          beats_total;
  int                          groups_total;
  int                          stale_total;
  int                          flush_total;
  int                          drain_total;
  int                          partial_total;
  int                          half_total;
  int                          split_total;
  int                          split_flushed;
  int                          trickle_beats;

  function automatic void error(string text);
    if (errors < 20) begin
      $display("FAIL egress: %s at cycle %0d", text, cycle);
    end
    errors++;
  endfunction

  function automatic int llr_count(int nt, mod_e mod);
    return 2 * nt * int'(bits_per_dim(mod));
  endfunction

  function automatic logic [LLR_W-1:0] random_llr();
    return LLR_W'(rng.range(-LLR_MAX, LLR_MAX));
  endfunction

  // Beats of a block as the stream must carry them, LLRs without gaps and the
  // last beat with TLAST and, when partial, TKEEP over its low bytes
  function automatic void push_beats(int ctx, bit block_end);
    while (block_llrs[ctx].size() >= LLR_PER_BEAT ||
           (block_end && block_llrs[ctx].size() != 0)) begin
      beat_t beat;
      int count;
      count = (block_llrs[ctx].size() < LLR_PER_BEAT) ? block_llrs[ctx].size() : LLR_PER_BEAT;
      beat.data = '0;
      beat.keep = '0;
      for (int i = 0; i < count; i++) begin
        beat.data[i*LLR_W+:LLR_W] = block_llrs[ctx].pop_front();
        beat.keep[i] = 1'b1;
      end
      beat.last = block_end && block_llrs[ctx].size() == 0;
      expect_q[ctx].push_back(beat);
    end
  endfunction

  // Next group of a context from its block generator
  function automatic group_t next_group(int ctx);
    group_t group;
    int n;
    if (block_left[ctx] == 0) begin
      block_left[ctx] = rng.chance(25) ? rng.range(1, 4) : rng.range(5, 60);
      block_nt[ctx]   = rng.range(2, NT_MAX);
      block_mod[ctx]  = rng.chance(50) ? MOD_QAM64 : mod_e'(rng.range(0, 2));
    end
    group.ctx = ctx;
    group.len = (block_left[ctx] < GROUP_MAX) ? block_left[ctx] : GROUP_MAX;
    group.nt = block_nt[ctx];
    group.mod = block_mod[ctx];
    group.blk_last = group.len == block_left[ctx];
    n = llr_count(group.nt, group.mod);
    for (int v = 0; v < group.len; v++) begin
      group.llr[v] = '0;
      for (int i = 0; i < n; i++) begin
        group.llr[v][i] = random_llr();
      end
    end
    return group;
  endfunction

  function automatic int group_words(group_t group);
    return (group.len * llr_count(group.nt, group.mod) + WORD_LLRS - 1) / WORD_LLRS;
  endfunction

  // Scheduler with one reservation per frame, groups issued in that order
  group_t pending      [NUM_CTX];
  bit     pending_valid[NUM_CTX];

  function automatic void reserve();
    int candidates[$];
    int ctx;
    // Groups are reserved as they issue, so only a couple wait here
    if (cycle - last_reserve < 4 || issue_q.size() > 2 || !rng.chance(80)) begin
      return;
    end
    for (int i = 0; i < NUM_CTX; i++) begin
      bit wants;
      wants = (phase[i] == PHASE_RUN && traffic) ||
          (phase[i] == PHASE_DRAIN && (block_left[i] != 0 || pending_valid[i]));
      if (wants && !pending_valid[i]) begin
        pending[i] = next_group(i);
        pending_valid[i] = 1'b1;
      end
      if (wants && pending_valid[i] && group_words(pending[i]) <= int'(words_avail[i])) begin
        candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) begin
      return;
    end
    ctx = candidates[rng.range(0, candidates.size()-1)];
    begin
      group_t group;
      int n;
      group = pending[ctx];
      pending_valid[ctx] = 1'b0;
      block_left[ctx] -= group.len;
      group.epoch = epoch_now[ctx];
      group.ready = cycle + PIPE_DELAY + rng.range(0, 8);
      n = llr_count(group.nt, group.mod);
      for (int v = 0; v < group.len; v++) begin
        for (int i = 0; i < n; i++) begin
          block_llrs[ctx].push_back(group.llr[v][i]);
        end
      end
      push_beats(ctx, group.blk_last);
      if (group.blk_last) begin
        blocks_left[ctx]++;
      end
      if ((group.len * n) % WORD_LLRS != 0 && (group.len * n) % WORD_LLRS <= LLR_PER_BEAT) begin
        half_total++;
      end
      if ((group.len * n) % LLR_PER_BEAT != 0) begin
        partial_total++;
      end
      issue_q.push_back(group);
      groups_total++;
      rsv <= 1'b1;
      rsv_ctx <= CTX_W'(ctx);
      rsv_words <= 5'(group_words(group));
      last_reserve = cycle;
    end
  endfunction

  function automatic void issue();
    group_t group;
    soft_vec_t next;
    if (issue_q.size() == 0 || cycle - last_issue < 4 || cycle < issue_q[0].ready || !rng.chance(
            95
        )) begin
      return;
    end
    group = issue_q[0];
    next = '0;
    next.tag.ctx = CTX_W'(group.ctx);
    next.tag.epoch = group.epoch;
    next.tag.seq = SEQ_W'(rng.range(0, 15));
    next.tag.bank = rng.chance(50);
    next.tag.grp_first = issue_vector == 0;
    next.tag.grp_last = issue_vector == group.len - 1;
    next.tag.blk_last = group.blk_last && issue_vector == group.len - 1;
    next.tag.nt = NT_W'(group.nt);
    next.tag.mod = group.mod;
    next.tag.k = kmode_e'(rng.range(0, 2));
    next.llr = group.llr[issue_vector];
    valid <= 1'b1;
    vec   <= next;
    last_issue = cycle;
    if (group.epoch == epoch_now[group.ctx]) begin
      vectors_sent[group.ctx]++;
    end else begin
      stale_total++;
    end
    issue_vector++;
    if (issue_vector == group.len) begin
      issue_vector = 0;
      void'(issue_q.pop_front());
    end
  endfunction

  function automatic bit issue_pending(int ctx);
    foreach (issue_q[i]) begin
      if (issue_q[i].ctx == ctx) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Sinks grant ahead of the beats. At times one context holds back, and
  // another grants a single beat only once the previous one has arrived.
  function automatic void grant();
    int ctx;
    int count;
    ctx = rng.range(0, NUM_CTX - 1);
    if (trickle[ctx]) begin
      if (!traffic || cycle - trickle_since[ctx] > 3000) begin
        trickle[ctx] = 1'b0;
      end else begin
        if (granted[ctx] == received[ctx]) begin
          granted[ctx] += 1;
          lcr_valid <= 1'b1;
          lcr_ctx   <= CTX_W'(ctx);
          lcr_count <= CREDIT_W'(1);
        end
        return;
      end
    end
    if (NUM_CTX > 2 && ctx == 2 && traffic && rng.chance(2)) begin
      trickle[ctx] = 1'b1;
      trickle_since[ctx] = cycle;
      return;
    end
    if (withhold[ctx] && traffic) begin
      if (cycle - withhold_since[ctx] > 4000 && rng.chance(1)) begin
        withhold[ctx] = 1'b0;
      end
      return;
    end
    if (NUM_CTX > 1 && ctx == 1 && traffic && rng.chance(1) && rng.chance(10)) begin
      withhold[ctx] = 1'b1;
      withhold_since[ctx] = cycle;
      return;
    end
    count = rng.chance(20) ? 1 : rng.range(1, 32);
    if (granted[ctx] - received[ctx] + count <= CREDIT_AHEAD && rng.chance(60)) begin
      granted[ctx] += count;
      lcr_valid <= 1'b1;
      lcr_ctx   <= CTX_W'(ctx);
      lcr_count <= CREDIT_W'(count);
    end
  endfunction

  function automatic void check_outputs();
    // Stream beat accepted in the previous cycle
    if (stalled_r) begin
      if (!llr_tvalid || llr_tdata != stalled_beat.data || llr_tkeep != stalled_beat.keep ||
          llr_tlast != stalled_beat.last || llr_tid != stalled_tid) begin
        error("beat changed while stalled");
      end
    end
    stalled_r = llr_tvalid && !ready_r;
    stalled_beat.data = llr_tdata;
    stalled_beat.keep = llr_tkeep;
    stalled_beat.last = llr_tlast;
    stalled_tid = llr_tid;

    if (llr_tvalid && ready_r) begin
      int ctx = int'(llr_tid);
      beats_total++;
      received[ctx]++;
      if (trickle[ctx]) begin
        trickle_beats++;
      end
      if (received[ctx] > granted[ctx]) begin
        error($sformatf("context %0d beat without credit", ctx));
      end
      for (int i = 0; i < LLR_PER_BEAT; i++) begin
        if (!llr_tkeep[i] && llr_tdata[i*LLR_W+:LLR_W] != '0) begin
          error("nonzero byte outside TKEEP");
        end
      end
      if (expect_q[ctx].size() == 0) begin
        error($sformatf("context %0d beat with nothing expected", ctx));
      end else begin
        beat_t beat = expect_q[ctx].pop_front();
        if (llr_tdata != beat.data || llr_tkeep != beat.keep || llr_tlast != beat.last) begin
          error($sformatf(
                "context %0d beat %h keep %h last %0d, expected %h keep %h last %0d",
                ctx,
                llr_tdata,
                llr_tkeep,
                llr_tlast,
                beat.data,
                beat.keep,
                beat.last
                ));
        end
        if (beat.last) begin
          blocks_left[ctx]--;
        end
      end
      if (llr_tlast) begin
        blocks_done[ctx]++;
      end
      if (phase[ctx] == PHASE_OFF) begin
        error($sformatf("context %0d beat after its abort", ctx));
      end
    end

    if (lab_valid) begin
      int ctx = int'(lab_ctx);
      if (!lab_due[ctx]) begin
        error($sformatf("unexpected abort for context %0d", ctx));
      end
      lab_due[ctx] = 1'b0;
      // The sink drops whatever the aborted context still owed it
      expect_q[ctx].delete();
      block_llrs[ctx].delete();
      blocks_left[ctx] = 0;
    end

    if (stat_vec) begin
      vectors_seen[stat_vec_ctx]++;
    end
    if (stat_blk) begin
      blocks_seen[stat_blk_ctx]++;
    end
  endfunction

  function automatic void control(int ctx);
    int age = cycle - phase_since[ctx];
    case (phase[ctx])
      PHASE_RUN: begin
        if (traffic && age > 6000 && rng.chance(1) && rng.chance(5)) begin
          phase[ctx] = rng.chance(50) ? PHASE_RESET : PHASE_DRAIN;
          phase_since[ctx] = cycle;
          if (phase[ctx] == PHASE_RESET) begin
            // Work in flight becomes stale
            epoch_now[ctx] = epoch_now[ctx] + 1'b1;
            pending_valid[ctx] = 1'b0;
            block_left[ctx] = 0;
          end
        end
      end
      PHASE_DRAIN: begin
        if (block_left[ctx] == 0 && !pending_valid[ctx] && !issue_pending(
                ctx
            ) && expect_q[ctx].size() == 0 && age > 8) begin
          start_flush(ctx);
          drain_total++;
        end
      end
      PHASE_RESET: begin
        if (!issue_pending(ctx) && age > 2 * PIPE_DELAY) begin
          start_flush(ctx);
        end
      end
      PHASE_FLUSH: begin
        if (age == 2 && !ctx_busy[ctx]) begin
          error($sformatf("context %0d not busy after its flush", ctx));
        end
        if (age >= 2 && !ctx_busy[ctx]) begin
          if (lab_due[ctx]) begin
            error($sformatf("context %0d idle before its abort", ctx));
          end
          phase[ctx] = PHASE_OFF;
          phase_since[ctx] = cycle;
        end else if (age > BUSY_LIMIT) begin
          error($sformatf("context %0d busy for %0d cycles after its flush", ctx, age));
          phase_since[ctx] = cycle;
        end
      end
      PHASE_OFF: begin
        if (traffic && age > 50 && rng.chance(5)) begin
          phase[ctx] = PHASE_RUN;
          phase_since[ctx] = cycle;
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void start_flush(int ctx);
    phase[ctx] = PHASE_FLUSH;
    phase_since[ctx] = cycle;
    flush_next[ctx] = 1'b1;
    lab_due[ctx] = 1'b1;
    flush_total++;
  endfunction

  function automatic bit all_done();
    foreach (phase[i]) begin
      if (phase[i] != PHASE_OFF || expect_q[i].size() != 0) begin
        return 1'b0;
      end
    end
    return issue_q.size() == 0;
  endfunction

  initial begin
    int rsv_sum;
    rng = new(plusarg_seed(), 2);
    rst_n = 1'b0;
    valid = 1'b0;
    vec = '0;
    rsv = 1'b0;
    rsv_ctx = '0;
    rsv_words = '0;
    llr_tready = 1'b0;
    lcr_valid = 1'b0;
    lcr_ctx = '0;
    lcr_count = '0;
    ctx_flush = '0;
    o_done = 1'b0;
    errors = 0;
    split_total = 0;
    split_flushed = 0;
    trickle_beats = 0;
    cycle = 0;
    traffic = 1'b1;
    last_issue = -10;
    last_reserve = -10;
    issue_vector = 0;
    ready_r = 1'b0;
    stalled_r = 1'b0;

    // Reserves cover the largest group at any alignment and fit the pool
    rsv_sum = 0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      egr_rsv[ctx] = 8'(RESERVE_MIN);
      rsv_sum += RESERVE_MIN;
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      int extra;
      extra = rng.range(0, 3);
      if (rsv_sum + extra <= EGR_PAGES - 8) begin
        egr_rsv[ctx] += 8'(extra);
        rsv_sum += extra;
      end
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      egr_ceil[ctx] = rng.chance(25) ? 8'd0 : 8'(rng.range(1, (EGR_PAGES - rsv_sum) / 2 + 1));
      ctx_epoch[ctx] = EPOCH_W'(rng.range(0, 15));
      epoch_now[ctx] = ctx_epoch[ctx];
      blocks_done[ctx] = 0;
      phase[ctx] = PHASE_RUN;
      phase_since[ctx] = 0;
      block_left[ctx] = 0;
      granted[ctx] = 0;
      received[ctx] = 0;
      withhold[ctx] = 1'b0;
      trickle[ctx] = 1'b0;
      lab_due[ctx] = 1'b0;
      pending_valid[ctx] = 1'b0;
      vectors_sent[ctx] = 0;
      vectors_seen[ctx] = 0;
      blocks_left[ctx] = 0;
      blocks_seen[ctx] = 0;
    end

    repeat (4) @(posedge i_clk);
    rst_n <= 1'b1;

    while (cycle < CYCLES || (!all_done() && cycle < CYCLES + WIND_DOWN)) begin
      @(posedge i_clk);
      cycle++;
      valid <= 1'b0;
      rsv <= 1'b0;
      lcr_valid <= 1'b0;
      flush_next = '0;
      if (cycle == CYCLES) begin
        traffic = 1'b0;
        for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
          withhold[ctx] = 1'b0;
          if (phase[ctx] == PHASE_RUN) begin
            phase[ctx] = PHASE_DRAIN;
            phase_since[ctx] = cycle;
          end
        end
      end

      check_outputs();
      if (u_dut.pick && (u_dut.u_store.pick_grant & u_dut.u_store.split_req) != '0) begin
        split_total++;
      end
      if ((ctx_flush & u_dut.u_store.second_r) != '0) begin
        split_flushed++;
      end
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        control(ctx);
      end
      reserve();
      issue();
      grant();

      // Context controls change together, after every decision of the cycle
      ctx_flush <= flush_next;

      // TREADY mostly high, with stretches of backpressure
      ready_r = rng.chance(cycle % 2000 < 300 ? 20 : 80);
      llr_tready <= ready_r;
    end

    // Let the last credit message land before the counts are compared
    @(posedge i_clk);
    valid <= 1'b0;
    rsv <= 1'b0;
    lcr_valid <= 1'b0;
    llr_tready <= 1'b0;
    repeat (2) @(posedge i_clk);

    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (expect_q[ctx].size() != 0 || phase[ctx] != PHASE_OFF) begin
        error($sformatf(
              "context %0d left %0d beats undelivered in phase %s",
              ctx,
              expect_q[ctx].size(),
              phase[ctx].name()
              ));
      end
      if (vectors_seen[ctx] != vectors_sent[ctx]) begin
        error(
            $sformatf(
            "context %0d wrote %0d vectors, expected %0d", ctx, vectors_seen[ctx], vectors_sent[ctx]
            ));
      end
      if (blocks_seen[ctx] != blocks_done[ctx]) begin
        error($sformatf(
              "context %0d counted %0d blocks, %0d last beats left",
              ctx,
              blocks_seen[ctx],
              blocks_done[ctx]
              ));
      end
      // Credits survive every flush
      if (int'(u_dut.u_out.credit_r[ctx]) != granted[ctx] - received[ctx]) begin
        error($sformatf(
              "context %0d holds %0d credits, sink granted %0d more than it got",
              ctx,
              u_dut.u_out.credit_r[ctx],
              granted[ctx] - received[ctx]
              ));
      end
    end
    if (beats_total < CYCLES / 8 || flush_total < 2 || drain_total < 1 || stale_total == 0 ||
        split_total == 0 || (NUM_CTX > 2 && trickle_beats == 0)) begin
      error($sformatf(
            "too little traffic: %0d beats, %0d flushes, %0d drains, %0d stale, %0d split words, %0d trickled beats",
            beats_total,
            flush_total,
            drain_total,
            stale_total,
            split_total,
            trickle_beats
            ));
    end
    $display(
        "egress: %0d groups, %0d beats, %0d half words, %0d words sent on one credit at a time (%0d cut by a flush), %0d trickled beats, %0d partial beats, %0d flushes (%0d drains), %0d stale vectors, %0d errors",
        groups_total, beats_total, half_total, split_total, split_flushed, trickle_beats,
        partial_total, flush_total, drain_total, stale_total, errors);
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
