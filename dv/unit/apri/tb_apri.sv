// jmd_apri against decoders, a scheduler and a reference stream of its own
module tb_apri
  import jmd_pkg::*;
#(
    parameter int DELAY = 300
);
  timeunit 1ns; timeprecision 10ps;

  localparam int CYCLES = 200000;
  localparam int WIND_DOWN = 40000;
  localparam int GLOBAL_RESET_AT = CYCLES / 2;
  localparam int PAGE_BEATS = 2 * APR_PAGE_WORDS;
  localparam int RESERVE_CREDITS = APR_RSV_PAGES * PAGE_BEATS;
  localparam int QUIET = 3 * NUM_CTX + 8;
  localparam int BUSY_LIMIT = 64;
  // A vector read within this many cycles before its context's flush may
  // take bytes that the flush has already given away
  localparam int FLUSH_SHADOW = 8;

  typedef enum int {
    PHASE_OFF,
    PHASE_RUN,
    PHASE_DRAIN,
    PHASE_RESET,
    PHASE_FLUSH
  } phase_e;

  // Special behaviour of a context's decoder from its enable to its reset
  typedef enum int {
    ROLE_NORMAL,
    ROLE_OVERRUN,
    ROLE_AHEAD
  } role_e;

  typedef struct {
    int   length;
    int   nt;
    mod_e mod;
    int   bytes;
    int   llrs;
    int   beats;
  } block_t;

  typedef struct {
    logic [LLR_DATA_W-1:0]   data;
    logic [LLR_PER_BEAT-1:0] keep;
    int                      ctx;
    bit                      last;
    bit                      credited;
    // decided in the cycle the beat is accepted
    bit                      stored;
  } beat_t;

  typedef struct {
    int                   due;
    int                   ctx;
    int                   issued;
    bit                   check;
    logic [APR_REC_W-1:0] llr;
  } record_t;

  logic                                     clk;
  logic                                     rst_n;
  logic                                     apr_tvalid;
  logic                                     apr_tready;
  logic       [  LLR_DATA_W-1:0]            apr_tdata;
  logic       [LLR_PER_BEAT-1:0]            apr_tkeep;
  logic       [       CTX_W-1:0]            apr_tdest;
  logic                                     apr_tlast;
  logic                                     acr_valid;
  logic       [       CTX_W-1:0]            acr_ctx;
  logic       [    CREDIT_W-1:0]            acr_count;
  logic                                     acr_clear;
  logic       [   APR_CNT_W-1:0]            stored     [NUM_CTX];
  logic       [     NUM_CTX-1:0]            end_valid;
  logic       [  APR_LLRS_W-1:0]            end_llrs   [NUM_CTX];
  logic                                     pop;
  logic       [       CTX_W-1:0]            pop_ctx;
  logic                                     rd_valid;
  vec_tag_t                                 rd_tag;
  logic                                     soft_valid;
  logic       [ LLR_PER_VEC-1:0][LLR_W-1:0] soft_llr;
  ctx_state_e                               ctx_state  [NUM_CTX];
  logic       [     NUM_CTX-1:0]            ctx_enable;
  logic       [     NUM_CTX-1:0]            ctx_flush;
  logic       [     NUM_CTX-1:0]            ctx_busy;
  logic       [             7:0]            apr_ceil   [NUM_CTX];
  logic       [             7:0]            free_pages;
  logic                                     stat_drop;
  logic       [       CTX_W-1:0]            stat_ctx;
  logic                                     fault;
  logic       [       CTX_W-1:0]            fault_ctx;

  initial clk = 1'b0;
  always #1.25 clk = !clk;

  jmd_apri #(
      .SOFT_DELAY(DELAY)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_apr_tvalid(apr_tvalid),
      .o_apr_tready(apr_tready),
      .i_apr_tdata (apr_tdata),
      .i_apr_tkeep (apr_tkeep),
      .i_apr_tdest (apr_tdest),
      .i_apr_tlast (apr_tlast),
      .o_acr_valid (acr_valid),
      .o_acr_ctx   (acr_ctx),
      .o_acr_count (acr_count),
      .o_acr_clear (acr_clear),
      .o_stored    (stored),
      .o_end_valid (end_valid),
      .o_end_llrs  (end_llrs),
      .i_pop       (pop),
      .i_pop_ctx   (pop_ctx),
      .i_rd_valid  (rd_valid),
      .i_rd_tag    (rd_tag),
      .o_soft_valid(soft_valid),
      .o_soft_llr  (soft_llr),
      .i_ctx_state (ctx_state),
      .i_ctx_enable(ctx_enable),
      .i_ctx_flush (ctx_flush),
      .o_ctx_busy  (ctx_busy),
      .i_apr_ceil  (apr_ceil),
      .o_free_pages(free_pages),
      .o_stat_drop (stat_drop),
      .o_stat_ctx  (stat_ctx),
      .o_fault     (fault),
      .o_fault_ctx (fault_ctx)
  );

  // Random source: xorshift64*, seeded from +seed
  bit [63:0] rng_state;

  function automatic bit [63:0] rng_next();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 64'h2545f4914f6cdd1d;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'((rng_next() >> 32) % 64'(longint'(high) - longint'(low) + 1));
  endfunction

  function automatic bit chance(int percent);
    return random_range(0, 99) < percent;
  endfunction

  // Contexts
  phase_e                   phase             [NUM_CTX];
  role_e                    role              [NUM_CTX];
  int                       phase_since       [NUM_CTX];
  ctx_state_e               state_next        [NUM_CTX];
  logic       [NUM_CTX-1:0] enable_next;
  logic       [NUM_CTX-1:0] flush_next;

  // Decoders
  block_t                   blocks            [NUM_CTX] [$];
  int                       sent_blocks       [NUM_CTX];
  int                       done_blocks       [NUM_CTX];
  int                       popped_blocks     [NUM_CTX];
  beat_t                    send_q            [NUM_CTX] [$];
  int                       credits           [NUM_CTX];
  int                       granted           [NUM_CTX];
  int                       spent             [NUM_CTX];
  bit                       clear_due         [NUM_CTX];
  bit                       cleared           [NUM_CTX];
  int                       last_message      [NUM_CTX];
  int                       overrun_sent      [NUM_CTX];
  int                       overrun_goal      [NUM_CTX];
  int                       overrun_at        [NUM_CTX];
  int                       pause_until       [NUM_CTX];
  bit                       faulted           [NUM_CTX];
  bit                       quick             [NUM_CTX];
  int                       last_store        [NUM_CTX];
  bit                       popped_now        [NUM_CTX];
  bit                       inflight;
  beat_t                    inflight_beat;

  // Reference of what the unit holds
  byte                      stream_q          [NUM_CTX] [$];
  longint                   stream_base       [NUM_CTX];
  longint                   read_pos          [NUM_CTX];
  longint                   stored_beats      [NUM_CTX];
  int                       open_beats        [NUM_CTX];
  int                       ends_q            [NUM_CTX] [$];
  int                       fault_due_q       [      $];
  int                       fault_ctx_q       [      $];

  // Scheduler
  int                       align;
  int                       claim             [NUM_CTX];
  int                       block_claim       [NUM_CTX];
  int                       next_vector       [NUM_CTX];
  bit                       group_busy;
  bit                       group_flagged;
  int                       group_ctx;
  int                       group_left;
  int                       plain_nt;
  mod_e                     plain_mod;
  record_t                  records_q         [      $];

  // Counts
  int                       cycle;
  int                       errors;
  int                       expect_drop       [NUM_CTX];
  int                       seen_drop         [NUM_CTX];
  int                       stored_total;
  int                       dropped_total;
  int                       vectors_flagged;
  int                       vectors_plain;
  int                       vectors_unchecked;
  int                       blocks_done;
  int                       blocks_one_beat;
  int                       blocks_25_beats;
  int                       blocks_partial;
  int                       held_reads;
  int                       held_kept;
  int                       end_with_pop;
  int                       short_ends;
  int                       dropped_ends;
  int                       free_kills;
  int                       flush_kills;
  int                       flushed_beats;
  int                       flush_drops;
  bit                       junk_sent         [NUM_CTX];
  int                       junk_ctx;
  int                       flush_total;
  int                       drain_total;
  int                       overrun_total;
  int                       ahead_total;
  int                       faults_seen;
  int                       queue_peak;
  bit                       traffic;
  bit                       burst;
  bit                       solo;

  function automatic void error(string text);
    if (errors < 20) begin
      $display("FAIL apri: %s at cycle %0d", text, cycle);
    end
    errors++;
  endfunction

  function automatic bit running(int ctx);
    return phase[ctx] == PHASE_RUN || phase[ctx] == PHASE_DRAIN;
  endfunction

  // Blocks
  function automatic block_t make_block(int ctx);
    block_t block;
    int     target;
    block.nt = random_range(1, NT_MAX);
    case (random_range(
        0, 2
    ))
      0: block.mod = MOD_QPSK;
      1: block.mod = MOD_QAM16;
      default: block.mod = MOD_QAM64;
    endcase
    block.bytes = 2 * block.nt * int'(bits_per_dim(block.mod));
    target = random_range(0, 99);
    if (target < 10 && block.bytes <= LLR_PER_BEAT) begin
      // One beat
      block.length = random_range(1, LLR_PER_BEAT / block.bytes);
    end else if (target < 25 && (400 / block.bytes) * block.bytes > 384) begin
      // 25 beats
      block.length = random_range(384 / block.bytes + 1, 400 / block.bytes);
    end else if (target < 45) begin
      block.length = random_range(1, 3);
    end else begin
      block.length = random_range(1, 60);
    end
    if (role[ctx] == ROLE_AHEAD) begin
      block.length = random_range(1, 4);
    end
    // One block a little longer than the reserve, so that its last beats
    // find no credit
    if (role[ctx] == ROLE_OVERRUN) begin
      block.length = ((RESERVE_CREDITS - 1 + random_range(1, 10)) * LLR_PER_BEAT + block.bytes) /
          block.bytes;
    end
    block.llrs  = block.length * block.bytes;
    block.beats = (block.llrs + LLR_PER_BEAT - 1) / LLR_PER_BEAT;
    return block;
  endfunction

  function automatic void queue_block(int ctx, block_t block);
    for (int beat_index = 0; beat_index < block.beats; beat_index++) begin
      beat_t beat;
      int    valid;
      for (int word = 0; word < LLR_DATA_W / 32; word++) begin
        beat.data[word*32+:32] = 32'(rng_next() >> 32);
      end
      beat.ctx = ctx;
      beat.last = beat_index == block.beats - 1;
      valid = beat.last ? block.llrs - LLR_PER_BEAT * (block.beats - 1) : LLR_PER_BEAT;
      beat.keep = LLR_PER_BEAT'((longint'(1) << valid) - 1);
      // TKEEP counts only on a TLAST beat
      if (!beat.last && chance(20)) begin
        beat.keep = LLR_PER_BEAT'(rng_next());
      end
      beat.credited = 1'b1;
      send_q[ctx].push_back(beat);
    end
    sent_blocks[ctx]++;
    if (block.beats == 1) begin
      blocks_one_beat++;
    end
    if (block.beats == 25) begin
      blocks_25_beats++;
    end
    if (block.llrs % LLR_PER_BEAT != 0) begin
      blocks_partial++;
    end
  endfunction

  // Decoder: the next beat of a context, or an overrun beat without credit
  function automatic bit decoder_ready(int ctx);
    if (send_q[ctx].size() == 0) begin
      if (!running(ctx) || cleared[ctx]) begin
        return 1'b0;
      end
      // A decoder runs at most four blocks ahead, or five to fault
      if (sent_blocks[ctx] - done_blocks[ctx] < blocks[ctx].size() &&
          sent_blocks[ctx] - popped_blocks[ctx] < (role[ctx] == ROLE_AHEAD ? 5 : 4)) begin
        int index = sent_blocks[ctx] - done_blocks[ctx];
        // In a burst, a block of one beat that fills its page is read while
        // its word still waits in the write queue, and frees the page there
        if (burst && role[ctx] == ROLE_NORMAL && (stored_beats[ctx] + longint'(inflight &&
            inflight_beat.ctx == ctx)) % PAGE_BEATS == PAGE_BEATS - 1 && chance(
                50
            )) begin
          blocks[ctx][index].nt = 1;
          blocks[ctx][index].mod = MOD_QPSK;
          blocks[ctx][index].bytes = 2;
          blocks[ctx][index].length = random_range(1, 8);
          blocks[ctx][index].llrs = 2 * blocks[ctx][index].length;
          blocks[ctx][index].beats = 1;
        end
        queue_block(ctx, blocks[ctx][index]);
      end
    end
    if (send_q[ctx].size() == 0 || cycle < pause_until[ctx]) begin
      return 1'b0;
    end
    // The fifth block end of a decoder that runs ahead often waits for the
    // next frame, where the scheduler may pop an end beside it
    if (role[ctx] == ROLE_AHEAD && send_q[ctx][0].last && sent_blocks[ctx] - popped_blocks[ctx] == 5 &&
        ends_q[ctx].size() == 4 && ((cycle + 1 - align) % FRAME != 0 || group_busy) && chance(
            90
        )) begin
      return 1'b0;
    end
    if (credits[ctx] > 0) begin
      return 1'b1;
    end
    // Provably no credit: the reserve was spent, no page can come back and
    // no message is on its way
    return role[ctx] == ROLE_OVERRUN && phase[ctx] == PHASE_RUN &&
        granted[ctx] == RESERVE_CREDITS && spent[ctx] == RESERVE_CREDITS &&
        cycle - last_message[ctx] > QUIET && overrun_sent[ctx] < overrun_goal[ctx];
  endfunction

  function automatic void send_beat();
    int candidates[$];
    int ctx;
    beat_t beat;
    for (int i = 0; i < NUM_CTX; i++) begin
      if (decoder_ready(i)) begin
        candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) begin
      return;
    end
    // Bursts go round the contexts in order, which fills the pairing
    // registers and then completes a word in every cycle
    if (burst) begin
      ctx = candidates[0];
      foreach (candidates[i]) begin
        if (candidates[i] > int'(apr_tdest)) begin
          ctx = candidates[i];
          break;
        end
      end
    end else begin
      ctx = candidates[random_range(0, candidates.size()-1)];
    end
    beat = send_q[ctx].pop_front();
    // A decoder often takes a while between blocks, so that a block that
    // ends on a half word is read before the next beat comes
    if (beat.last && (chance(40) || solo)) begin
      pause_until[ctx] = cycle + random_range(10, 80);
    end
    if (credits[ctx] > 0) begin
      credits[ctx]--;
      spent[ctx]++;
    end else begin
      beat.credited = 1'b0;
      overrun_sent[ctx]++;
      overrun_total++;
      overrun_at[ctx] = cycle;
      // The block ran out before the goal
      if (send_q[ctx].size() == 0) begin
        overrun_goal[ctx] = overrun_sent[ctx];
      end
    end
    apr_tvalid <= 1'b1;
    apr_tdata  <= beat.data;
    apr_tkeep  <= beat.keep;
    apr_tdest  <= CTX_W'(ctx);
    apr_tlast  <= beat.last;
    accept(beat);
  endfunction

  // A beat that is not part of any block
  function automatic void send_junk(int ctx, bit credited);
    beat_t beat;
    beat.data = LLR_DATA_W'(rng_next());
    beat.keep = '1;
    beat.ctx = ctx;
    beat.last = chance(50);
    beat.credited = credited;
    if (credited) begin
      credits[ctx]--;
      spent[ctx]++;
    end
    apr_tvalid <= 1'b1;
    apr_tdata  <= beat.data;
    apr_tkeep  <= beat.keep;
    apr_tdest  <= CTX_W'(ctx);
    apr_tlast  <= beat.last;
    accept(beat);
  endfunction

  // A beat is stored or dropped in the cycle it is accepted, with the state
  // and flush driven beside it, and reaches the unit's counts in the next
  // one, unless the context is flushed then
  function automatic void accept(ref beat_t beat);
    beat.stored = beat.credited && (state_next[beat.ctx] == CTX_RUNNING ||
        state_next[beat.ctx] == CTX_DRAINING) && !flush_next[beat.ctx];
    inflight = 1'b1;
    inflight_beat = beat;
  endfunction

  function automatic void settle_beat();
    beat_t beat = inflight_beat;
    int ctx = beat.ctx;
    if (!inflight) begin
      return;
    end
    inflight = 1'b0;
    if (beat.stored && flush_next[ctx]) begin
      flushed_beats++;
      return;
    end
    if (!beat.stored) begin
      if (beat.last && running(ctx)) begin
        dropped_ends++;
      end
      expect_drop[ctx]++;
      dropped_total++;
      return;
    end
    stored_total++;
    stored_beats[ctx]++;
    last_store[ctx] = cycle;
    for (int index = 0; index < LLR_PER_BEAT; index++) begin
      stream_q[ctx].push_back(byte'(beat.data[index*8+:8]));
    end
    open_beats[ctx]++;
    if (beat.last) begin
      int llrs = LLR_PER_BEAT * (open_beats[ctx] - 1) + $countones(beat.keep);
      if (role[ctx] == ROLE_OVERRUN && overrun_sent[ctx] != 0) begin
        short_ends++;
      end
      open_beats[ctx] = 0;
      if (ends_q[ctx].size() < 4) begin
        if (ends_q[ctx].size() == 3 && popped_now[ctx]) begin
          end_with_pop++;
        end
        ends_q[ctx].push_back(llrs);
      end else begin
        fault_due_q.push_back(cycle + 1);
        fault_ctx_q.push_back(ctx);
        faulted[ctx] = 1'b1;
      end
    end
  endfunction

  // Expected record of a vector at the context's read position
  function automatic logic [APR_REC_W-1:0] take_bytes(int ctx, int bytes, bit round);
    logic [APR_REC_W-1:0] llr = '0;
    for (int index = 0; index < bytes; index++) begin
      longint position = read_pos[ctx] + index;
      if (position - stream_base[ctx] >= stream_q[ctx].size()) begin
        error($sformatf("context %0d reads byte %0d past its stream", ctx, position));
      end else begin
        llr[index*LLR_W+:LLR_W] = stream_q[ctx][position-stream_base[ctx]];
      end
    end
    if ((read_pos[ctx] + bytes - 1) / 16 == stored_beats[ctx] - 1 && stored_beats[ctx] % 2 == 1)
    begin
      held_reads++;
    end
    read_pos[ctx] += bytes;
    if (round) begin
      read_pos[ctx] = (read_pos[ctx] + 15) / 16 * 16;
    end
    while (stream_base[ctx] < read_pos[ctx] && stream_q[ctx].size() != 0) begin
      void'(stream_q[ctx].pop_front());
      stream_base[ctx]++;
    end
    return llr;
  endfunction

  function automatic void issue(int ctx, bit flagged, int nt, mod_e mod, bit blk_last, bit first,
                                bit last);
    vec_tag_t tag;
    record_t record;
    logic [$bits(vec_tag_t)-1:0] bits;
    bits = $bits(vec_tag_t)'(rng_next());
    tag = vec_tag_t'(bits);
    tag.ctx = CTX_W'(ctx);
    tag.nt = NT_W'(nt);
    tag.mod = mod;
    tag.apri = flagged;
    tag.blk_last = blk_last;
    tag.grp_first = first;
    tag.grp_last = last;
    record.due = cycle + DELAY;
    record.ctx = ctx;
    record.issued = cycle;
    record.check = 1'b1;
    record.llr = flagged ? take_bytes(ctx, 2 * nt * int'(bits_per_dim(mod)), blk_last) : '0;
    records_q.push_back(record);
    rd_valid <= 1'b1;
    rd_tag   <= tag;
    if (flagged) begin
      vectors_flagged++;
    end else begin
      vectors_plain++;
    end
  endfunction

  // Scheduler: groups run in consecutive frames, one vector per frame
  function automatic bit group_eligible(int ctx);
    block_t block;
    int     left;
    if (blocks[ctx].size() == 0 || faulted[ctx] ||
        (role[ctx] == ROLE_OVERRUN && overrun_sent[ctx] < overrun_goal[ctx])) begin
      return 1'b0;
    end
    block = blocks[ctx][0];
    left  = block.length - next_vector[ctx];
    if (left > GROUP_MAX) begin
      return stored_beats[ctx] - claim[ctx] >= block.bytes;
    end
    return stored_beats[ctx] >= block_claim[ctx] + block.beats && ends_q[ctx].size() != 0 &&
        ends_q[ctx][0] == block.llrs;
  endfunction

  function automatic void schedule();
    int candidates[$];
    int ctx;
    if ((cycle - align) % FRAME != 0) begin
      return;
    end
    if (group_busy && !running(group_ctx)) begin
      group_busy = 1'b0;
    end
    if (!group_busy) begin
      if (!chance(85)) begin
        return;
      end
      for (int i = 0; i < NUM_CTX; i++) begin
        if (running(i) && group_eligible(i)) begin
          candidates.push_back(i);
        end
      end
      if (candidates.size() != 0 && (chance(85) || !traffic)) begin
        block_t block;
        ctx = candidates[random_range(0, candidates.size()-1)];
        // A fifth block end on its way goes beside the pop of this context
        foreach (candidates[i]) begin
          if (inflight && inflight_beat.ctx == candidates[i] && inflight_beat.last &&
              ends_q[candidates[i]].size() == 4) begin
            ctx = candidates[i];
          end
        end
        // In a burst the context stored last goes first, so that words are
        // read while they still wait in the write queue
        if (burst) begin
          foreach (candidates[i]) begin
            if (last_store[candidates[i]] > last_store[ctx]) begin
              ctx = candidates[i];
            end
          end
        end
        block = blocks[ctx][0];
        group_busy = 1'b1;
        group_flagged = 1'b1;
        group_ctx = ctx;
        group_left = block.length - next_vector[ctx];
        if (group_left > GROUP_MAX) begin
          group_left = GROUP_MAX;
          claim[ctx] += block.bytes;
        end else begin
          claim[ctx] = block_claim[ctx] + block.beats;
          block_claim[ctx] = claim[ctx];
          pop <= 1'b1;
          pop_ctx <= CTX_W'(ctx);
          popped_now[ctx] = 1'b1;
          void'(ends_q[ctx].pop_front());
          popped_blocks[ctx]++;
        end
      end else begin
        // A group of an unflagged block
        for (int i = 0; i < NUM_CTX; i++) begin
          if (phase[i] == PHASE_RUN) begin
            candidates.push_back(i);
          end
        end
        if (candidates.size() == 0 || !traffic || !chance(30)) begin
          return;
        end
        group_busy = 1'b1;
        group_flagged = 1'b0;
        group_ctx = candidates[random_range(0, candidates.size()-1)];
        group_left = random_range(1, GROUP_MAX);
        plain_nt = random_range(1, NT_MAX);
        plain_mod = mod_e'(random_range(0, 2));
      end
      issue_next(1'b1);
    end else begin
      issue_next(1'b0);
    end
  endfunction

  function automatic void issue_next(bit first);
    int ctx = group_ctx;
    bit last = group_left == 1;
    if (group_flagged) begin
      block_t block = blocks[ctx][0];
      bit blk_last = next_vector[ctx] == block.length - 1;
      issue(ctx, 1'b1, block.nt, block.mod, blk_last, first, last);
      next_vector[ctx]++;
      if (blk_last) begin
        void'(blocks[ctx].pop_front());
        next_vector[ctx] = 0;
        done_blocks[ctx]++;
        blocks_done++;
      end
    end else begin
      issue(ctx, 1'b0, plain_nt, plain_mod, last && chance(50), first, last);
    end
    group_left--;
    group_busy = group_left != 0;
  endfunction

  // Context control
  function automatic void reset_model(int ctx);
    blocks[ctx].delete();
    send_q[ctx].delete();
    stream_q[ctx].delete();
    ends_q[ctx].delete();
    stream_base[ctx] = 0;
    read_pos[ctx] = 0;
    stored_beats[ctx] = 0;
    open_beats[ctx] = 0;
    claim[ctx] = 0;
    block_claim[ctx] = 0;
    next_vector[ctx] = 0;
    sent_blocks[ctx] = 0;
    done_blocks[ctx] = 0;
    popped_blocks[ctx] = 0;
    overrun_sent[ctx] = 0;
    overrun_goal[ctx] = 0;
    overrun_at[ctx] = 0;
    pause_until[ctx] = 0;
    faulted[ctx] = 1'b0;
    junk_sent[ctx] = 1'b0;
  endfunction

  function automatic void start_flush(int ctx);
    phase[ctx] = PHASE_FLUSH;
    phase_since[ctx] = cycle;
    flush_next[ctx] = 1'b1;
    flush_total++;
    reset_model(ctx);
    credits[ctx]   = 0;
    clear_due[ctx] = 1'b1;
    foreach (records_q[i]) begin
      if (records_q[i].ctx == ctx && cycle - records_q[i].issued <= FLUSH_SHADOW) begin
        records_q[i].check = 1'b0;
        vectors_unchecked++;
      end
    end
  endfunction

  function automatic void start_reset(int ctx);
    quick[ctx] = 1'b0;
    phase[ctx] = PHASE_RESET;
    phase_since[ctx] = cycle;
    state_next[ctx] = CTX_RESETTING;
  endfunction

  function automatic bit context_idle(int ctx);
    return blocks[ctx].size() == 0 && send_q[ctx].size() == 0 && !(inflight &&
        inflight_beat.ctx == ctx) && !(group_busy && group_ctx == ctx);
  endfunction

  function automatic void control(int ctx);
    int age = cycle - phase_since[ctx];
    case (phase[ctx])
      PHASE_OFF: begin
        if (traffic && !(solo && ctx != 0) && !ctx_busy[ctx] && !clear_due[ctx] && age > 10 &&
            chance(
                (solo || cycle < 3000) ? 30 : 3
            )) begin
          phase[ctx] = PHASE_RUN;
          phase_since[ctx] = cycle;
          state_next[ctx] = CTX_RUNNING;
          enable_next[ctx] = 1'b1;
          cleared[ctx] = 1'b0;
          credits[ctx] = 0;
          granted[ctx] = 0;
          spent[ctx] = 0;
          reset_model(ctx);
          role[ctx] = ROLE_NORMAL;
          if (solo || cycle < 3000) begin
            role[ctx] = ROLE_NORMAL;
          end else if (chance(10)) begin
            role[ctx] = ROLE_AHEAD;
            ahead_total++;
          end else if (apr_ceil[ctx] == 0 && chance(40)) begin
            role[ctx] = ROLE_OVERRUN;
            overrun_goal[ctx] = random_range(1, 12);
          end
          if (role[ctx] == ROLE_OVERRUN) begin
            blocks[ctx].push_back(make_block(ctx));
          end else begin
            repeat (random_range(2, 8)) begin blocks[ctx].push_back(make_block(ctx));
                end
          end
        end
      end
      PHASE_RUN: begin
        // Context 0 runs alone now and then, so that its groups follow each
        // other in the read-out
        if (solo && ((ctx != 0 && role[ctx] != ROLE_OVERRUN) || (ctx == 0 && role[ctx] == ROLE_AHEAD)))
        begin
          start_reset(ctx);
          return;
        end
        // An overrun block ends short or not at all, so the scheduler never
        // finishes it, and software resets the context
        if (role[ctx] == ROLE_OVERRUN && overrun_sent[ctx] >= overrun_goal[ctx] &&
            send_q[ctx].size() == 0 && !inflight && cycle - overrun_at[ctx] > 300) begin
          start_reset(ctx);
        end else if (faulted[ctx] && fault_due_q.size() == 0 && !inflight) begin
          // A fifth block end faulted the context, and software resets it
          start_reset(ctx);
        end else if (burst && role[ctx] != ROLE_OVERRUN && age > 50 && chance(
                1
            ) && chance(
                20
            )) begin
          // A reset in a burst, flushed at once, finds words of the context
          // still in the write queue
          start_reset(ctx);
          quick[ctx] = 1'b1;
        end else if (role[ctx] != ROLE_OVERRUN && age > 400 && chance(1)) begin
          if (chance(50)) begin
            start_reset(ctx);
          end else begin
            phase[ctx] = PHASE_DRAIN;
            phase_since[ctx] = cycle;
            state_next[ctx] = CTX_DRAINING;
          end
        end else if (role[ctx] != ROLE_OVERRUN && context_idle(ctx) && age > 20) begin
          if (solo && ctx == 0 && chance(30)) begin
            // A context reset as soon as it is idle starts its next chain
            // in the page it just left, which the gearbox must not take
            // for the word it kept
            start_reset(ctx);
            quick[ctx] = 1'b1;
          end else if ((chance(50) || (solo && ctx == 0)) && traffic && !(solo && ctx != 0)) begin
            repeat (random_range(1, 6)) begin blocks[ctx].push_back(make_block(ctx));
                end
          end else begin
            phase[ctx] = PHASE_DRAIN;
            phase_since[ctx] = cycle;
            state_next[ctx] = CTX_DRAINING;
          end
        end
      end
      PHASE_DRAIN: begin
        // The drain ends once the flagged blocks are done. A beat that the
        // decoder sends with a spare credit just before is stored and then
        // flushed.
        if (faulted[ctx] && fault_due_q.size() == 0 && !inflight) begin
          start_reset(ctx);
        end else if (junk_sent[ctx]) begin
          start_flush(ctx);
          drain_total++;
        end else if (context_idle(
                ctx
            ) && age > 4 && credits[ctx] > 0 && junk_ctx < 0 && chance(
                30
            )) begin
          junk_ctx = ctx;
          junk_sent[ctx] = 1'b1;
        end else if (context_idle(ctx) && age > 4) begin
          if (stored_beats[ctx] * 16 > read_pos[ctx]) begin
            error($sformatf("context %0d drained with beats left", ctx));
          end
          start_flush(ctx);
          drain_total++;
        end
      end
      PHASE_RESET: begin
        if ((quick[ctx] || age > random_range(
                1, 12
            )) && !(inflight && inflight_beat.ctx == ctx)) begin
          start_flush(ctx);
        end
      end
      PHASE_FLUSH: begin
        if (age == 1 && !ctx_busy[ctx]) begin
          error($sformatf("context %0d not busy after its flush", ctx));
        end
        if (age >= 1 && !ctx_busy[ctx]) begin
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

  // Checks of the outputs after the last clock edge
  function automatic void check_outputs();
    if (acr_valid) begin
      int ctx = int'(acr_ctx);
      last_message[ctx] = cycle;
      if (acr_clear) begin
        if (acr_count != '0) begin
          error("credit clear with a count");
        end
        if (!clear_due[ctx]) begin
          error($sformatf("unexpected credit clear for context %0d", ctx));
        end
        clear_due[ctx] = 1'b0;
        cleared[ctx]   = 1'b1;
        credits[ctx]   = 0;
      end else begin
        if (acr_count == '0) begin
          error("credit message with count 0");
        end
        if (cleared[ctx] || phase[ctx] == PHASE_OFF) begin
          error($sformatf("credit for context %0d after its clear", ctx));
        end
        credits[ctx] += int'(acr_count);
        granted[ctx] += int'(acr_count);
        if (role[ctx] == ROLE_OVERRUN && overrun_sent[ctx] < overrun_goal[ctx] &&
            granted[ctx] > RESERVE_CREDITS) begin
          error($sformatf("context %0d without a ceiling got %0d credits", ctx, granted[ctx]));
        end
      end
      if (credits[ctx] + (stored_beats[ctx] - read_pos[ctx] / 16) >
          PAGE_BEATS * (APR_RSV_PAGES + int'(apr_ceil[ctx]))) begin
        error($sformatf(
              "context %0d holds %0d credits with %0d beats unread",
              ctx,
              credits[ctx],
              stored_beats[ctx] - read_pos[ctx] / 16
              ));
      end
    end

    if (stat_drop) begin
      seen_drop[stat_ctx]++;
    end

    if (fault) begin
      faults_seen++;
      if (fault_due_q.size() == 0 || fault_due_q[0] != cycle || fault_ctx_q[0] != int'(fault_ctx))
      begin
        error($sformatf("unexpected fault for context %0d", fault_ctx));
      end else begin
        void'(fault_due_q.pop_front());
        void'(fault_ctx_q.pop_front());
      end
    end else if (fault_due_q.size() != 0 && fault_due_q[0] <= cycle) begin
      error($sformatf("missing fault for context %0d", fault_ctx_q[0]));
      void'(fault_due_q.pop_front());
      void'(fault_ctx_q.pop_front());
    end

    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (stored[ctx] != APR_CNT_W'(stored_beats[ctx])) begin
        error($sformatf(
              "context %0d shows %0d stored beats, expected %0d",
              ctx,
              stored[ctx],
              APR_CNT_W'(stored_beats[ctx])
              ));
      end
      if (end_valid[ctx] != (ends_q[ctx].size() != 0)) begin
        error($sformatf(
              "context %0d block end valid %0b, expected %0d ends",
              ctx,
              end_valid[ctx],
              ends_q[ctx].size()
              ));
      end else if (end_valid[ctx] && end_llrs[ctx] != APR_LLRS_W'(ends_q[ctx][0])) begin
        error($sformatf(
              "context %0d block end %0d, expected %0d", ctx, end_llrs[ctx], ends_q[ctx][0]));
      end
    end

    if (records_q.size() != 0 && records_q[0].due == cycle) begin
      record_t record = records_q.pop_front();
      if (!soft_valid) begin
        error($sformatf("record of the vector issued at %0d missing", record.issued));
      end else if (record.check && soft_llr != record.llr) begin
        error($sformatf("context %0d record %h, expected %h", record.ctx, soft_llr, record.llr));
      end
    end else if (soft_valid) begin
      error("record without a vector");
    end

    if (free_pages > 8'(APR_SHARED_PAGES) || (all_off() && free_pages != 8'(APR_SHARED_PAGES)))
    begin
      error($sformatf("%0d free shared pages of %0d", free_pages, APR_SHARED_PAGES));
    end
    if (rst_n && !apr_tready) begin
      error("TREADY low outside reset");
    end
    // A vector that starts in a word kept from a pairing register
    if (u_dut.u_read.read1 && u_dut.u_read.plan_apri_r && u_dut.u_read.res_valid_r &&
        u_dut.u_read.res_ctx_r == u_dut.u_read.plan_ctx_r &&
        u_dut.u_read.res_addr_r == u_dut.u_read.plan_w0_r && !u_dut.u_read.res_full_r &&
        u_dut.u_read.plan_span_r > 16) begin
      held_kept++;
    end
    // A queued word whose page is freed before it is written
    if (int'(u_dut.u_write.count_r) > queue_peak) begin
      queue_peak = int'(u_dut.u_write.count_r);
    end
  endfunction

  function automatic bit all_off();
    foreach (phase[i]) begin
      if (phase[i] != PHASE_OFF) begin
        return 1'b0;
      end
    end
    return records_q.size() == 0;
  endfunction

  // Queued words that are never written, counted at the clock edge that
  // drops them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_kills  <= 0;
      flush_kills <= 0;
    end else if ((u_dut.u_write.live_r & u_dut.u_write.kill) != '0) begin
      if (u_dut.page_free) begin
        free_kills <= free_kills + 1;
      end else begin
        flush_kills <= flush_kills + 1;
      end
    end
  end

  // Global reset: every context, credit and record is gone
  task automatic global_reset();
    apr_tvalid <= 1'b0;
    rst_n <= 1'b0;
    inflight = 1'b0;
    records_q.delete();
    fault_due_q.delete();
    fault_ctx_q.delete();
    group_busy = 1'b0;
    ctx_enable <= '0;
    ctx_flush  <= '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      reset_model(ctx);
      phase[ctx] = PHASE_OFF;
      phase_since[ctx] = cycle;
      state_next[ctx] = CTX_DISABLED;
      ctx_state[ctx] <= CTX_DISABLED;
      credits[ctx]   = 0;
      clear_due[ctx] = 1'b0;
      cleared[ctx]   = 1'b1;
    end
    repeat (4) begin
      @(negedge clk);
      cycle++;
      if (apr_tready || acr_valid || soft_valid || stat_drop || fault) begin
        error("outputs active in reset");
      end
    end
    // A beat in the first cycle after reset finds its context disabled
    rst_n <= 1'b1;
    align = random_range(0, FRAME - 1);
    send_junk(0, 1'b0);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = {32'h9e3779b9 ^ seed, 32'h7f4a7c15} | 64'd1;
    repeat (4) void'(rng_next());

    rst_n = 1'b0;
    apr_tvalid = 1'b0;
    apr_tdata = '0;
    apr_tkeep = '0;
    apr_tdest = '0;
    apr_tlast = 1'b0;
    pop = 1'b0;
    pop_ctx = '0;
    rd_valid = 1'b0;
    rd_tag = '0;
    ctx_enable = '0;
    ctx_flush = '0;
    errors = 0;
    cycle = 0;
    traffic = 1'b1;
    burst = 1'b1;
    junk_ctx = -1;
    inflight = 1'b0;
    group_busy = 1'b0;
    align = random_range(0, FRAME - 1);
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ctx_state[ctx] = CTX_DISABLED;
      state_next[ctx] = CTX_DISABLED;
      phase[ctx] = PHASE_OFF;
      role[ctx] = ROLE_NORMAL;
      phase_since[ctx] = 0;
      credits[ctx] = 0;
      cleared[ctx] = 1'b0;
      clear_due[ctx] = 1'b0;
      last_message[ctx] = 0;
      last_store[ctx] = 0;
      expect_drop[ctx] = 0;
      seen_drop[ctx] = 0;
      reset_model(ctx);
      // Some contexts get no shared pages, so their reserve alone limits them,
      // and the last one always
      apr_ceil[ctx] = (chance(30) || ctx == NUM_CTX - 1) ? 8'd0 :
          8'(random_range(1, APR_SHARED_PAGES));
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (cycle < CYCLES || (!all_off() && cycle < CYCLES + WIND_DOWN)) begin
      @(negedge clk);
      cycle++;
      apr_tvalid  <= 1'b0;
      rd_valid    <= 1'b0;
      pop <= 1'b0;
      enable_next = '0;
      flush_next  = '0;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        popped_now[ctx] = 1'b0;
      end
      if (cycle == CYCLES) begin
        traffic = 1'b0;
      end
      // Every context runs in a burst at the start, which fills the write
      // queue deepest
      if (cycle % 2000 == 0) begin
        burst = chance(40) || cycle < 3000;
      end
      solo = (cycle / 4000) % 3 == 1;

      check_outputs();

      if (cycle == GLOBAL_RESET_AT) begin
        global_reset();
        continue;
      end

      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (!traffic && phase[ctx] == PHASE_RUN) begin
          if (role[ctx] != ROLE_OVERRUN) begin
            phase[ctx] = PHASE_DRAIN;
            phase_since[ctx] = cycle;
            state_next[ctx] = CTX_DRAINING;
          end
        end
        control(ctx);
      end

      schedule();

      // The beat of the last cycle is decided with this cycle's controls
      settle_beat();

      if (junk_ctx >= 0) begin
        send_junk(junk_ctx, 1'b1);
        junk_ctx = -1;
      end else if (chance(burst ? 100 : 80)) begin
        send_beat();
      end else if (chance(3)) begin
        // A beat for a disabled context is dropped
        int ctx = random_range(0, NUM_CTX - 1);
        if (phase[ctx] == PHASE_OFF) begin
          send_junk(ctx, 1'b0);
        end
      end
      // A beat in the cycle of its context's flush is dropped
      if (!inflight) begin
        for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
          if (!inflight && flush_next[ctx] && chance(50)) begin
            send_junk(ctx, 1'b0);
            flush_drops++;
          end
        end
      end

      ctx_enable <= enable_next;
      ctx_flush  <= flush_next;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        ctx_state[ctx] <= state_next[ctx];
      end
    end

    // Final state
    if (!all_off()) begin
      error("contexts still active at the end");
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        $display(
            "context %0d: phase %s, role %s, %0d blocks, %0d beats to send, %0d credits, %0d stored, read at %0d, %0d ends",
            ctx, phase[ctx].name(), role[ctx].name(), blocks[ctx].size(), send_q[ctx].size(),
            credits[ctx], stored_beats[ctx], read_pos[ctx], ends_q[ctx].size());
      end
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (seen_drop[ctx] != expect_drop[ctx]) begin
        error($sformatf(
              "context %0d counted %0d drops, expected %0d", ctx, seen_drop[ctx], expect_drop[ctx]
              ));
      end
    end
    if (blocks_done < 50 || blocks_one_beat < 5 || blocks_25_beats < 3 || blocks_partial < 20 ||
        vectors_plain < 100 || flush_total < 10 || drain_total < 5 || overrun_total < 10 ||
        faults_seen < 2 || held_reads < 10 || held_kept < 2 || end_with_pop < 1 ||
        short_ends < 3 || dropped_ends < 3 || flushed_beats < 3 || flush_drops < 3) begin
      error("too little of some traffic");
    end
    $display(
        "apri: %0d beats stored, %0d dropped (%0d without credit), %0d blocks read (%0d of one beat, %0d of 25 beats, %0d partial), %0d flagged and %0d unflagged vectors (%0d unchecked at flushes), %0d reads of a held half (%0d kept), %0d flushes (%0d drains), %0d fifth block ends (%0d ends with a pop beside them), %0d short block ends after drops, %0d TLAST beats dropped, %0d beats flushed after they were stored, %0d dropped in their flush cycle, %0d queued words of freed pages, %0d of flushed contexts, write queue peak %0d, delay %0d, %0d errors",
        stored_total, dropped_total, overrun_total, blocks_done, blocks_one_beat, blocks_25_beats,
        blocks_partial, vectors_flagged, vectors_plain, vectors_unchecked, held_reads, held_kept,
        flush_total, drain_total, faults_seen, end_with_pop, short_ends, dropped_ends,
        flushed_beats, flush_drops, free_kills, flush_kills, queue_peak, DELAY, errors);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL apri: %0d errors", errors);
    end
    $finish;
  end

endmodule
