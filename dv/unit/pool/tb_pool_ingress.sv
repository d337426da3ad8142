// jmd_ingress against a channelizer, a scheduler and a scoreboard of its own
module tb_pool_ingress
  import jmd_pkg::*;
  import tb_pool_pkg::*;
#(
    parameter int CYCLES = 60000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);
  localparam int SHARED_PAGES = SMP_PAGES - NUM_CTX * SMP_RSV_PAGES;
  localparam int READ_LATENCY = 4;
  localparam int QUIET = 48;
  localparam int BUSY_LIMIT = 400;
  localparam int WIND_DOWN = 30000;

  typedef enum int {
    ITEM_NORMAL,
    ITEM_DROP,
    ITEM_STRAY,
    ITEM_BREAK_DEST,
    ITEM_BREAK_FIRST,
    ITEM_MISMATCH,
    ITEM_OVERRUN
  } item_e;

  typedef enum int {
    PHASE_OFF,
    PHASE_RUN,
    PHASE_DRAIN,
    PHASE_RESET,
    PHASE_FLUSH
  } phase_e;

  typedef struct {
    logic [SMP_DATA_W-1:0] data;
    logic [CTX_W-1:0]      dest;
    logic [1:0]            user;
    logic                  last;
    // effects applied when the beat is sent
    int                    kind;
  } beat_t;

  typedef struct {
    logic [SMP_WORD_W-1:0] data;
    logic                  last;
  } vector_t;

  typedef struct {
    vec_tag_t              tag;
    logic [SMP_WORD_W-1:0] data;
    int                    due;
  } read_t;

  // Beat effects
  localparam int EFFECT_NONE = 0;
  localparam int EFFECT_STORE = 1;
  localparam int EFFECT_DROP = 2;
  localparam int EFFECT_PROTO = 3;
  localparam int EFFECT_STORE_PROTO = 4;

  logic                        rst_n;
  logic                        smp_tvalid;
  logic                        smp_tready;
  logic       [SMP_DATA_W-1:0] smp_tdata;
  logic       [     CTX_W-1:0] smp_tdest;
  logic       [           1:0] smp_tuser;
  logic                        smp_tlast;
  logic                        scr_valid;
  logic       [     CTX_W-1:0] scr_ctx;
  logic       [  CREDIT_W-1:0] scr_count;
  logic                        scr_clear;
  logic       [   NUM_CTX-1:0] grp_valid;
  grp_desc_t                   grp_desc     [NUM_CTX];
  logic                        grp_take;
  logic       [     CTX_W-1:0] grp_take_ctx;
  logic                        rd_valid;
  vec_tag_t                    rd_tag;
  logic                        vec_valid;
  vec_tag_t                    vec_tag;
  logic       [SMP_WORD_W-1:0] vec_data;
  ctx_state_e                  ctx_state    [NUM_CTX];
  logic       [   NUM_CTX-1:0] ctx_enable;
  logic       [   NUM_CTX-1:0] ctx_flush;
  logic       [   NUM_CTX-1:0] ctx_busy;
  logic       [           7:0] smp_ceil     [NUM_CTX];
  logic                        stat_drop;
  logic                        stat_proto;
  logic       [     CTX_W-1:0] stat_ctx;

  jmd_ingress u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_smp_tvalid  (smp_tvalid),
      .o_smp_tready  (smp_tready),
      .i_smp_tdata   (smp_tdata),
      .i_smp_tdest   (smp_tdest),
      .i_smp_tuser   (smp_tuser),
      .i_smp_tlast   (smp_tlast),
      .o_scr_valid   (scr_valid),
      .o_scr_ctx     (scr_ctx),
      .o_scr_count   (scr_count),
      .o_scr_clear   (scr_clear),
      .o_grp_valid   (grp_valid),
      .o_grp_desc    (grp_desc),
      .i_grp_take    (grp_take),
      .i_grp_take_ctx(grp_take_ctx),
      .i_rd_valid    (rd_valid),
      .i_rd_tag      (rd_tag),
      .o_vec_valid   (vec_valid),
      .o_vec_tag     (vec_tag),
      .o_vec_data    (vec_data),
      .i_ctx_state   (ctx_state),
      .i_ctx_enable  (ctx_enable),
      .i_ctx_flush   (ctx_flush),
      .o_ctx_busy    (ctx_busy),
      .i_smp_ceil    (smp_ceil),
      .o_stat_drop   (stat_drop),
      .o_stat_proto  (stat_proto),
      .o_stat_ctx    (stat_ctx)
  );

  // Context controls for the next cycle
  logic       [NUM_CTX-1:0] enable_next;
  logic       [NUM_CTX-1:0] flush_next;
  ctx_state_e               state_next  [NUM_CTX];

  // Unpacked arrays follow on the falling edge, which the ingress sees at
  // the next rising edge just as if they were driven there
  always_ff @(negedge i_clk) begin
    ctx_state <= state_next;
  end

  // Scoreboard
  int          cycle;
  int unsigned seed;
  int          errors;
  beat_t       beats_q       [      $];
  vector_t     stored_q      [NUM_CTX] [$];
  grp_desc_t   groups_q      [NUM_CTX] [$];
  int          closed_at_q   [NUM_CTX] [$];
  read_t       reads_q       [      $];
  phase_e      phase         [NUM_CTX];
  int          phase_since   [NUM_CTX];
  int          credits       [NUM_CTX];
  bit          cleared       [NUM_CTX];
  bit          clear_due     [NUM_CTX];
  int          last_message  [NUM_CTX];
  int          last_break    [NUM_CTX];
  bit          overrun       [NUM_CTX];
  int          overrun_since [NUM_CTX];
  int          open_len      [NUM_CTX];
  int          block_left    [NUM_CTX];
  int          expect_drop   [NUM_CTX];
  int          expect_proto  [NUM_CTX];
  int          seen_drop     [NUM_CTX];
  int          seen_proto    [NUM_CTX];
  // Vector whose first beat went out
  vector_t     partial_vec;
  // a broken first beat must be followed by another first beat
  bit          first_needed;
  // scheduler
  int          issue_ctx_q   [      $];
  int          issue_len_q   [      $];
  int          last_read;
  int          last_take;
  int          refill_ctx;
  int          refill_due;
  bit          traffic;
  int          stored_total;
  int          read_total;
  int          flush_total;
  int          drain_total;
  int          overrun_total;
  int          proto_total;
  int          empty_total;

  function automatic void error(string text);
    if (errors < 20) begin
      $display("FAIL ingress: %s at cycle %0d", text, cycle);
    end
    errors++;
  endfunction

  tb_pool_random rng;

  function automatic int unsigned random32();
    return 32'(rng.next() >> 32);
  endfunction

  function automatic int random_range(int low, int high);
    return rng.range(low, high);
  endfunction

  function automatic logic [SMP_DATA_W-1:0] random_beat();
    logic [SMP_DATA_W-1:0] data;
    for (int word = 0; word < SMP_DATA_W / 32; word++) begin
      data[word*32+:32] = random32();
    end
    return data;
  endfunction

  function automatic bit chance(int percent);
    return random_range(0, 99) < percent;
  endfunction

  // Group builder. A group closes at TLAST, and a full group without it is
  // held until the next stored vector or a dropped TLAST. A dropped TLAST
  // with no group open leaves a group of length 0 with blk_last set.
  function automatic void close_group(int ctx, bit last);
    grp_desc_t desc;
    desc.len = GRP_LEN_W'(open_len[ctx]);
    desc.blk_last = last;
    groups_q[ctx].push_back(desc);
    closed_at_q[ctx].push_back(cycle);
    open_len[ctx] = 0;
  endfunction

  function automatic void vector_stored(int ctx, vector_t vector);
    stored_q[ctx].push_back(vector);
    stored_total++;
    if (open_len[ctx] == GROUP_MAX) begin
      close_group(ctx, 1'b0);
    end
    open_len[ctx]++;
    if (vector.last) begin
      close_group(ctx, 1'b1);
    end
  endfunction

  function automatic void vector_dropped(int ctx, bit last);
    expect_drop[ctx]++;
    if (last && (open_len[ctx] != 0 || running(ctx))) begin
      close_group(ctx, 1'b1);
    end
  endfunction

  function automatic bit empty_at_head(int ctx);
    return groups_q[ctx].size() != 0 && groups_q[ctx][0].len == '0;
  endfunction

  function automatic bit running(int ctx);
    return phase[ctx] == PHASE_RUN || phase[ctx] == PHASE_DRAIN;
  endfunction

  function automatic int beats_for(int ctx);
    int count = 0;
    foreach (beats_q[i]) begin
      if (beats_q[i].dest == CTX_W'(ctx)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Next block position of a context as {first, last}
  function automatic logic [1:0] block_position(int ctx);
    logic [1:0] position;
    if (block_left[ctx] == 0) begin
      block_left[ctx] = chance(20) ? random_range(1, 3) : random_range(1, 40);
      position[1] = 1'b1;
    end else begin
      position[1] = 1'b0;
    end
    block_left[ctx]--;
    position[0] = block_left[ctx] == 0;
    return position;
  endfunction

  function automatic void queue_vector(int ctx, int first_kind, int second_kind, bit flip_user);
    beat_t first;
    beat_t second;
    logic [1:0] position;
    position = block_position(ctx);
    first.data = random_beat();
    first.dest = CTX_W'(ctx);
    first.user = {1'b1, position[1] ^ flip_user};
    first_needed = 1'b0;
    first.last = 1'b0;
    first.kind = first_kind;
    second.data = random_beat();
    second.dest = CTX_W'(ctx);
    second.user = 2'b00;
    second.last = position[0];
    second.kind = second_kind;
    beats_q.push_back(first);
    beats_q.push_back(second);
  endfunction

  // One new stream item
  function automatic void new_item();
    int ctx;
    int other;
    int pick;
    int candidates[$];

    ctx  = random_range(0, NUM_CTX - 1);
    pick = random_range(0, 99);

    // A context that provably has no credit left sends anyway
    foreach (overrun[i]) begin
      if (overrun[i] && phase[i] == PHASE_RUN && credits[i] == 0 &&
          cycle - last_message[i] > QUIET && cycle - overrun_since[i] > QUIET &&
          cycle - last_break[i] > QUIET) begin
        queue_vector(i, EFFECT_NONE, EFFECT_DROP, 1'b0);
        overrun_total++;
        if (chance(40)) begin
          overrun[i] = 1'b0;
        end
        return;
      end
    end

    // Blocks of draining contexts are finished, nothing else starts
    if (!traffic) begin
      for (int i = 0; i < NUM_CTX; i++) begin
        if (phase[i] == PHASE_DRAIN && block_left[i] != 0 && credits[i] > 0) begin
          candidates.push_back(i);
        end
      end
      if (candidates.size() != 0) begin
        ctx = candidates[random_range(0, candidates.size()-1)];
        credits[ctx]--;
        queue_vector(ctx, EFFECT_NONE, EFFECT_STORE, 1'b0);
      end
      return;
    end

    if (pick < 3 && !first_needed) begin
      beat_t stray;
      stray.data = random_beat();
      stray.dest = CTX_W'(ctx);
      stray.user = 2'b00;
      stray.last = chance(50);
      stray.kind = EFFECT_PROTO;
      beats_q.push_back(stray);
      return;
    end

    if (pick < 8) begin
      if (phase[ctx] == PHASE_OFF) begin
        queue_vector(ctx, EFFECT_NONE, EFFECT_DROP, 1'b0);
      end
      return;
    end

    for (int i = 0; i < NUM_CTX; i++) begin
      if ((phase[i] == PHASE_RUN || (phase[i] == PHASE_DRAIN && block_left[i] != 0)) &&
          credits[i] > 0) begin
        candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) begin
      return;
    end
    ctx = candidates[random_range(0, candidates.size()-1)];
    credits[ctx]--;

    if (pick < 11 && phase[ctx] == PHASE_RUN) begin
      // Break the vector after its first beat
      beat_t first;
      beat_t second;
      first.data = random_beat();
      first.dest = CTX_W'(ctx);
      first.user = 2'b10;
      first.last = 1'b0;
      first.kind = EFFECT_PROTO;
      if (pick < 9 && NUM_CTX > 1) begin
        other = (ctx + 1 + random_range(0, NUM_CTX - 2)) % NUM_CTX;
        second.data = random_beat();
        second.dest = CTX_W'(other);
        second.user = 2'b00;
        second.last = 1'b0;
        second.kind = EFFECT_NONE;
        beats_q.push_back(first);
        beats_q.push_back(second);
      end else begin
        beats_q.push_back(first);
        first_needed = 1'b1;
      end
      // The credit comes back through the sideband
      return;
    end

    if (pick < 14 && phase[ctx] == PHASE_RUN) begin
      queue_vector(ctx, EFFECT_NONE, EFFECT_STORE_PROTO, 1'b1);
      return;
    end

    queue_vector(ctx, EFFECT_NONE, EFFECT_STORE, 1'b0);
  endfunction

  // Effects of a beat as the ingress sees it
  function automatic void beat_sent(beat_t beat);
    int ctx = int'(beat.dest);
    if (beat.user[1] && beat.kind != EFFECT_PROTO) begin
      first_needed = 1'b0;
    end
    if (beat.user[1]) begin
      partial_vec.data = SMP_WORD_W'(beat.data);
      if (beat.kind == EFFECT_PROTO) begin
        // A broken vector's credit comes back later, so no overrun until then
        expect_proto[ctx]++;
        proto_total++;
        last_break[ctx] = cycle;
      end
    end else begin
      case (beat.kind)
        EFFECT_STORE, EFFECT_STORE_PROTO: begin
          vector_t vector;
          vector.data = SMP_WORD_W'({beat.data, partial_vec.data[SMP_DATA_W-1:0]});
          vector.last = beat.last;
          vector_stored(ctx, vector);
          if (beat.kind == EFFECT_STORE_PROTO) begin
            expect_proto[ctx]++;
          end
        end
        EFFECT_DROP: vector_dropped(ctx, beat.last);
        EFFECT_PROTO: expect_proto[ctx]++;
        default: ;
      endcase
    end
  endfunction

  // Enable, drain, reset and flush
  function automatic void control(int ctx);
    int age = cycle - phase_since[ctx];
    bit empty_shown = running(ctx) && empty_at_head(ctx) && grp_valid[ctx];
    bit settled = cycle - last_take > 2 && beats_for(ctx) == 0;

    // An empty block faults the context in jmd_sched, and software resets it
    if (empty_shown && settled) begin
      if (grp_desc[ctx] != groups_q[ctx][0]) begin
        error($sformatf("context %0d head group %p, expected an empty block", ctx, grp_desc[ctx]));
      end
      empty_total++;
      phase[ctx] = PHASE_RESET;
      phase_since[ctx] = cycle;
      state_next[ctx] = CTX_RESETTING;
      return;
    end

    case (phase[ctx])
      PHASE_OFF: begin
        if (traffic && !ctx_busy[ctx] && !clear_due[ctx] && age > 20 && chance(
                2
            ) && beats_for(
                ctx
            ) == 0) begin
          phase[ctx] = PHASE_RUN;
          phase_since[ctx] = cycle;
          state_next[ctx] = CTX_RUNNING;
          enable_next[ctx] = 1'b1;
          cleared[ctx] = 1'b0;
          open_len[ctx] = 0;
          block_left[ctx] = 0;
          overrun[ctx] = smp_ceil[ctx] == 0 && chance(50);
          overrun_since[ctx] = cycle;
        end
      end
      PHASE_RUN: begin
        if (age > 3000 && chance(1) && beats_for(ctx) == 0) begin
          if (chance(50)) begin
            phase[ctx] = PHASE_RESET;
            state_next[ctx] = CTX_RESETTING;
          end else begin
            phase[ctx] = PHASE_DRAIN;
            state_next[ctx] = CTX_DRAINING;
          end
          phase_since[ctx] = cycle;
        end
      end
      PHASE_DRAIN: begin
        // The channelizer finishes its block, then everything is read out
        if (block_left[ctx] == 0 && beats_for(
                ctx
            ) == 0 && stored_q[ctx].size() == 0 && open_len[ctx] == 0 && !issue_pending(
                ctx
            ) && age > 10) begin
          start_flush(ctx);
          drain_total++;
        end
      end
      PHASE_RESET: begin
        if (age > 12 && beats_for(ctx) == 0) begin
          start_flush(ctx);
        end
      end
      PHASE_FLUSH: begin
        // The flush reaches the ingress one cycle after we drive it, and
        // its busy flag is seen here one cycle after that
        if (age == 2 && !ctx_busy[ctx]) begin
          error($sformatf("context %0d not busy after its flush", ctx));
        end
        if (age >= 2 && !ctx_busy[ctx]) begin
          if (clear_due[ctx]) begin
            error($sformatf("context %0d idle before its credit clear", ctx));
          end
          phase[ctx] = PHASE_OFF;
          phase_since[ctx] = cycle;
          state_next[ctx] = CTX_DISABLED;
        end else if (age > BUSY_LIMIT) begin
          error($sformatf("context %0d busy for %0d cycles after its flush", ctx, age));
          phase_since[ctx] = cycle;
        end
      end
      default: ;
    endcase
  endfunction

  function automatic bit issue_pending(int ctx);
    foreach (issue_ctx_q[i]) begin
      if (issue_ctx_q[i] == ctx) begin
        return 1'b1;
      end
    end
    foreach (reads_q[i]) begin
      if (int'(reads_q[i].tag.ctx) == ctx) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void start_flush(int ctx);
    int keep_ctx[$];
    int keep_len[$];
    phase[ctx] = PHASE_FLUSH;
    phase_since[ctx] = cycle;
    flush_next[ctx] = 1'b1;
    flush_total++;
    stored_q[ctx].delete();
    groups_q[ctx].delete();
    closed_at_q[ctx].delete();
    foreach (issue_ctx_q[i]) begin
      if (issue_ctx_q[i] != ctx) begin
        keep_ctx.push_back(issue_ctx_q[i]);
        keep_len.push_back(issue_len_q[i]);
      end
    end
    issue_ctx_q = keep_ctx;
    issue_len_q = keep_len;
    open_len[ctx] = 0;
    credits[ctx] = 0;
    clear_due[ctx] = 1'b1;
    overrun[ctx] = 1'b0;
  endfunction

  // Scheduler that takes head groups and reads their vectors one per frame
  function automatic void schedule();
    int candidates[$];
    int ctx;

    if (issue_ctx_q.size() < 2 && cycle - last_take >= 4 && chance(60)) begin
      for (int i = 0; i < NUM_CTX; i++) begin
        bit waiting = grp_valid[i] && running(i) && !empty_at_head(i);
        if (waiting && !(overrun[i] && phase[i] == PHASE_RUN)) begin
          candidates.push_back(i);
        end
      end
      if (candidates.size() != 0) begin
        ctx = candidates[random_range(0, candidates.size()-1)];
        if (groups_q[ctx].size() == 0) begin
          error($sformatf("context %0d offers a group that was never closed", ctx));
        end else begin
          if (grp_desc[ctx] != groups_q[ctx][0]) begin
            error($sformatf(
                  "context %0d head group %p, expected %p", ctx, grp_desc[ctx], groups_q[ctx][0]));
          end
          void'(groups_q[ctx].pop_front());
          void'(closed_at_q[ctx].pop_front());
          grp_take <= 1'b1;
          grp_take_ctx <= CTX_W'(ctx);
          issue_ctx_q.push_back(ctx);
          issue_len_q.push_back(int'(grp_desc[ctx].len));
          last_take = cycle;
          // The next closed group must show within three cycles
          if (closed_at_q[ctx].size() != 0 && cycle - closed_at_q[ctx][0] > 10) begin
            refill_ctx = ctx;
            refill_due = cycle + 5;
          end
        end
      end
    end

    if (issue_ctx_q.size() != 0 && cycle - last_read >= 4 && chance(90)) begin
      read_t read;
      logic [$bits(vec_tag_t)-1:0] bits;
      ctx = issue_ctx_q[0];
      bits = $bits(vec_tag_t)'({random32(), random32()});
      read.tag = vec_tag_t'(bits);
      read.tag.ctx = CTX_W'(ctx);
      read.due = cycle + READ_LATENCY + 1;
      if (stored_q[ctx].size() == 0) begin
        error($sformatf("context %0d read with no vector stored", ctx));
      end else begin
        read.data = stored_q[ctx].pop_front().data;
        reads_q.push_back(read);
        read_total++;
      end
      rd_valid <= 1'b1;
      rd_tag   <= read.tag;
      last_read = cycle;
      issue_len_q[0]--;
      if (issue_len_q[0] == 0) begin
        void'(issue_ctx_q.pop_front());
        void'(issue_len_q.pop_front());
      end
    end
  endfunction

  // Checks of the outputs seen in this cycle
  function automatic void check_outputs();
    if (scr_valid) begin
      int ctx = int'(scr_ctx);
      last_message[ctx] = cycle;
      if (scr_clear) begin
        if (scr_count != '0) begin
          error("credit clear with a count");
        end
        if (!clear_due[ctx]) begin
          error($sformatf("unexpected credit clear for context %0d", ctx));
        end
        clear_due[ctx] = 1'b0;
        cleared[ctx]   = 1'b1;
        credits[ctx]   = 0;
      end else begin
        if (scr_count == '0) begin
          error("credit message with count 0");
        end
        if (cleared[ctx]) begin
          error($sformatf("credit for context %0d after its clear", ctx));
        end
        credits[ctx] += int'(scr_count);
      end
      if (credits[ctx] + stored_q[ctx].size() > SMP_PAGE_WORDS * (SMP_RSV_PAGES + int'(smp_ceil[ctx]))) begin
        error($sformatf(
              "context %0d holds %0d credits with %0d vectors buffered",
              ctx,
              credits[ctx],
              stored_q[ctx].size()
              ));
      end
    end

    if (stat_drop || stat_proto) begin
      if (stat_drop && stat_proto) begin
        error("drop and protocol error in one cycle");
      end
      if (stat_drop) begin
        seen_drop[stat_ctx]++;
      end else begin
        seen_proto[stat_ctx]++;
      end
    end

    if (reads_q.size() != 0 && reads_q[0].due == cycle) begin
      read_t read = reads_q.pop_front();
      if (!vec_valid) begin
        error("read data missing after four cycles");
      end else if (vec_tag != read.tag) begin
        error($sformatf("read tag %h, expected %h", vec_tag, read.tag));
      end else if (vec_data != read.data) begin
        error($sformatf(
              "context %0d read data %h, expected %h", read.tag.ctx, vec_data[31:0], read.data[31:0]
              ));
      end
    end else if (vec_valid) begin
      error("read data without a read");
    end

    if (refill_due == cycle) begin
      if (!grp_valid[refill_ctx] && phase[refill_ctx] != PHASE_FLUSH) begin
        error($sformatf("context %0d head group missing four cycles after a take", refill_ctx));
      end
    end

    if (!smp_tready) begin
      error("TREADY low outside reset");
    end
  endfunction

  function automatic bit all_off();
    foreach (phase[i]) begin
      if (phase[i] != PHASE_OFF) begin
        return 1'b0;
      end
    end
    return beats_q.size() == 0;
  endfunction

  // Stimulus and checks, one cycle at a time
  initial begin
    rst_n = 1'b0;
    smp_tvalid = 1'b0;
    smp_tdata = '0;
    smp_tdest = '0;
    smp_tuser = '0;
    smp_tlast = 1'b0;
    grp_take = 1'b0;
    grp_take_ctx = '0;
    rd_valid = 1'b0;
    rd_tag = '0;
    ctx_enable = '0;
    ctx_flush = '0;
    o_done = 1'b0;
    errors = 0;
    seed = plusarg_seed();
    rng = new(seed, 1);
    cycle = 0;
    last_read = -10;
    last_take = -10;
    refill_due = -1;
    refill_ctx = 0;
    traffic = 1'b1;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ctx_state[ctx] = CTX_DISABLED;
      state_next[ctx] = CTX_DISABLED;
      phase[ctx] = PHASE_OFF;
      phase_since[ctx] = 0;
      credits[ctx] = 0;
      cleared[ctx] = 1'b0;
      clear_due[ctx] = 1'b0;
      last_message[ctx] = 0;
      last_break[ctx] = 0;
      overrun[ctx] = 1'b0;
      block_left[ctx] = 0;
      expect_drop[ctx] = 0;
      expect_proto[ctx] = 0;
      seen_drop[ctx] = 0;
      seen_proto[ctx] = 0;
      // Some contexts get no shared pages, so their reserve alone limits them
      smp_ceil[ctx] = chance(30) ? 8'd0 : 8'(random_range(1, SHARED_PAGES / 2));
    end
    repeat (4) @(posedge i_clk);
    rst_n <= 1'b1;

    while (cycle < CYCLES || (!all_off() && cycle < CYCLES + WIND_DOWN)) begin
      @(posedge i_clk);
      cycle++;
      smp_tvalid <= 1'b0;
      grp_take   <= 1'b0;
      rd_valid   <= 1'b0;
      enable_next = '0;
      flush_next  = '0;
      if (cycle == CYCLES) begin
        traffic = 1'b0;
      end

      check_outputs();
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        // Every running context drains at the end
        if (!traffic && phase[ctx] == PHASE_RUN && beats_for(ctx) == 0) begin
          phase[ctx] = PHASE_DRAIN;
          phase_since[ctx] = cycle;
          state_next[ctx] = CTX_DRAINING;
          overrun[ctx] = 1'b0;
        end
        control(ctx);
      end

      if (beats_q.size() == 0 && chance(85)) begin
        new_item();
      end
      // Idle cycles may fall between beats
      if (beats_q.size() != 0 && chance(90)) begin
        beat_t beat;
        beat = beats_q.pop_front();
        smp_tvalid <= 1'b1;
        smp_tdata  <= beat.data;
        smp_tdest  <= beat.dest;
        smp_tuser  <= beat.user;
        smp_tlast  <= beat.last;
        beat_sent(beat);
      end

      schedule();

      // Context controls change together, after every decision of the cycle
      ctx_enable <= enable_next;
      ctx_flush  <= flush_next;
    end

    // Final state
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (stored_q[ctx].size() != 0 || groups_q[ctx].size() != 0) begin
        error($sformatf(
              "context %0d left %0d vectors and %0d groups unread",
              ctx,
              stored_q[ctx].size(),
              groups_q[ctx].size()
              ));
      end
      if (seen_drop[ctx] != expect_drop[ctx]) begin
        error($sformatf(
              "context %0d counted %0d drops, expected %0d", ctx, seen_drop[ctx], expect_drop[ctx]
              ));
      end
      if (seen_proto[ctx] != expect_proto[ctx]) begin
        error($sformatf(
              "context %0d counted %0d protocol errors, expected %0d",
              ctx,
              seen_proto[ctx],
              expect_proto[ctx]
              ));
      end
    end
    if (read_total < CYCLES / 40 || flush_total < 2 || drain_total < 1) begin
      error($sformatf(
            "too little traffic: %0d reads, %0d flushes, %0d drains",
            read_total,
            flush_total,
            drain_total
            ));
    end
    $display(
        "ingress: %0d vectors stored, %0d read, %0d flushes (%0d drains), %0d overruns, %0d protocol errors, %0d empty blocks, %0d errors",
        stored_total, read_total, flush_total, drain_total, overrun_total, proto_total,
        empty_total, errors);
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
