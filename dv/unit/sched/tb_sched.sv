// jmd_sched testbench with models of the units around it

// Helpers take int arguments of which only the low bits index the models,
// and some tests leave figures of a shared helper unused.
/* verilator lint_off UNUSEDSIGNAL */
module tb_sched;
  import jmd_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int N = NUM_CTX;
  localparam int MAX_BLOCKS = 4096;
  localparam int WINDOW_CYCLES = 16384;
  localparam int WINDOW_FRAMES = WINDOW_CYCLES / FRAME;
  localparam int QR_SLOTS = 2;
  localparam int EGR_DELAY = 2;
  localparam int SETTLE = 4;
  localparam longint FRAME_CYCLES = longint'(FRAME);
  localparam int RATE_SUM_HALVES = 512;
  localparam int APR_ENDS_MAX = 4;
  localparam int CNT_MOD = 1 << APR_CNT_W;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // DUT ports
  logic [N-1:0] grp_valid;
  grp_desc_t grp_desc[N];
  logic grp_take;
  logic [CTX_W-1:0] grp_take_ctx;
  logic rd_valid;
  vec_tag_t rd_tag;
  bank_info_t bank_info[N][2];
  logic bank_load;
  logic [CTX_W-1:0] bank_load_ctx;
  logic bank_load_bank;
  logic [SEQ_W-1:0] bank_load_seq;
  logic [BLK_LEN_W-1:0] bank_load_len;
  mode_t bank_load_mode;
  logic bank_drain;
  logic [CTX_W-1:0] bank_drain_ctx;
  logic bank_drain_bank;
  logic [N-1:0] job_valid;
  qr_job_t job[N];
  logic [BLK_LEN_W-1:0] job_len[N];
  logic qr_ready;
  logic qr_grant;
  logic [CTX_W-1:0] qr_grant_ctx;
  logic qr_done;
  logic [CTX_W-1:0] qr_done_ctx;
  logic [QR_CYCLES_W-1:0] qr_done_cycles;
  logic [EGR_AVAIL_W-1:0] egr_avail[N];
  logic egr_rsv;
  logic [CTX_W-1:0] egr_rsv_ctx;
  logic [EGR_GRP_W-1:0] egr_rsv_words;
  ctx_state_e ctx_state[N];
  logic [EPOCH_W-1:0] ctx_epoch[N];
  logic [N-1:0] ctx_flush;
  logic [4:0] weight[N];
  logic [7:0] rate[N];
  logic [7:0] ceil_share[N];
  logic len_fault;
  logic [CTX_W-1:0] len_fault_ctx;
  logic [N-1:0] ctx_busy;
  logic [APR_CNT_W-1:0] apr_stored[N];
  logic [N-1:0] apr_end_valid;
  logic [APR_LLRS_W-1:0] apr_end_llrs[N];
  logic apr_pop;
  logic [CTX_W-1:0] apr_pop_ctx;
  logic apr_fault;
  logic [CTX_W-1:0] apr_fault_ctx;

  jmd_sched u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_grp_valid      (grp_valid),
      .i_grp_desc       (grp_desc),
      .o_grp_take       (grp_take),
      .o_grp_take_ctx   (grp_take_ctx),
      .o_rd_valid       (rd_valid),
      .o_rd_tag         (rd_tag),
      .i_bank_info      (bank_info),
      .o_bank_load      (bank_load),
      .o_bank_load_ctx  (bank_load_ctx),
      .o_bank_load_bank (bank_load_bank),
      .o_bank_load_seq  (bank_load_seq),
      .o_bank_load_len  (bank_load_len),
      .o_bank_load_mode (bank_load_mode),
      .o_bank_drain     (bank_drain),
      .o_bank_drain_ctx (bank_drain_ctx),
      .o_bank_drain_bank(bank_drain_bank),
      .i_job_valid      (job_valid),
      .i_job            (job),
      .i_job_len        (job_len),
      .i_qr_ready       (qr_ready),
      .o_qr_grant       (qr_grant),
      .o_qr_grant_ctx   (qr_grant_ctx),
      .i_qr_done        (qr_done),
      .i_qr_done_ctx    (qr_done_ctx),
      .i_qr_done_cycles (qr_done_cycles),
      .i_egr_words_avail(egr_avail),
      .o_egr_rsv        (egr_rsv),
      .o_egr_rsv_ctx    (egr_rsv_ctx),
      .o_egr_rsv_words  (egr_rsv_words),
      .i_ctx_state      (ctx_state),
      .i_ctx_epoch      (ctx_epoch),
      .i_ctx_flush      (ctx_flush),
      .i_weight         (weight),
      .i_rate           (rate),
      .i_ceil           (ceil_share),
      .o_len_fault      (len_fault),
      .o_len_fault_ctx  (len_fault_ctx),
      .o_ctx_busy       (ctx_busy),
      .i_apr_stored     (apr_stored),
      .i_apr_end_valid  (apr_end_valid),
      .i_apr_end_llrs   (apr_end_llrs),
      .o_apr_pop        (apr_pop),
      .o_apr_pop_ctx    (apr_pop_ctx),
      .o_apr_fault      (apr_fault),
      .o_apr_fault_ctx  (apr_fault_ctx)
  );

  // Random numbers (xorshift64*)
  bit [63:0] rng_state;

  function automatic int unsigned rand_below(int unsigned limit);
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return int'((rng_state * 64'h2545f4914f6cdd1d) >> 33) % limit;
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + rand_below(high - low + 1);
  endfunction

  // Test configuration
  int blocks_defined[N];
  int blk_ing_len[N][MAX_BLOCKS];
  int blk_desc_len[N][MAX_BLOCKS];
  mode_t blk_mode[N][MAX_BLOCKS];
  bit ing_gate[N];
  // A source that sends at most cfg_ahead vectors past the context's last
  // issue (0 for no limit), one vector every two cycles, each arriving
  // cfg_arrive_latency cycles after it is sent
  int cfg_ahead[N];
  int cfg_arrive_latency;
  int cfg_qr_min;
  int cfg_qr_max;
  int cfg_fetch_min;
  int cfg_fetch_max;
  bit cfg_fetch_at_start;
  int cfg_drain_min;
  int cfg_drain_max;
  int cfg_egr_cap[N];
  int cfg_egr_latency;
  int cfg_withhold_kind;
  int cfg_withhold_gap_min[N];
  int cfg_withhold_gap_max[N];
  bit cfg_hide_stale;
  bit req_enable[N];
  bit req_reset[N];
  bit req_drain[N];

  // A priori source: the decoder's blocks for each context in pairing order,
  // their LLR counts and whether each ends with TLAST. It stores at most one
  // beat a cycle per context, with the given chance in percent, while its
  // stored beats stay within its space ahead of the claim, up to a limit of
  // beats since the last flush, and it never queues more than four ends.
  int apr_blocks[N];
  int apr_len[N][MAX_BLOCKS];
  bit apr_tlast[N][MAX_BLOCKS];
  int src_rate[N];
  int src_space[N];
  int src_limit[N];
  int src_blk[N];
  int src_sent[N];
  int src_stored[N];
  int src_open[N];
  int src_ends[N][$];

  // The scheduler's claim on each stream as the interface specification
  // gives it, and the claim at the start of the current flagged block
  int apr_claim[N];
  int apr_start[N];
  int pops[N];
  int apr_faults[N];

  // Ingress model
  int src_sent_vectors[N];
  int src_arrived[N];
  longint src_arrivals[N][$];
  int ing_taken[N];
  int ing_blk[N];
  int ing_off[N];
  int ing_hide[N];
  bit ing_stale[N];
  grp_desc_t ing_stale_desc[N];
  bit hidden_shown[N];
  bit rd_active[N];
  int rd_blk[N];
  int rd_len[N];
  int rd_left[N];
  bit rd_grp_blk_last[N];
  bit ran_before[N];
  int blk_issued[N][MAX_BLOCKS];

  // Job queue and banks
  int job_next[N];
  int job_wait[N];
  bit job_held[N];
  bank_state_e bk_state[N][2];
  int bk_blk[N][2];
  int bk_drain_timer[N][2];
  typedef struct {
    int ctx;
    int bank;
    int blk;
    int cycles;
    int started;
  } qr_entry_t;
  qr_entry_t qr_queue[$];
  bit qr_done_next;
  int qr_done_ctx_next;
  int qr_done_cycles_next;

  // Egress
  int egr_used[N];
  typedef struct {
    longint due;
    int ctx;
    int words;
  } release_t;
  release_t releases[$];
  int egr_hist[N][EGR_DELAY];
  bit egr_withheld[N];
  int drain_rate[N];
  int drain_credit[N];
  int withhold_left[N];
  int withhold_wait[N];

  // Contexts
  ctx_state_e st[N];
  bit [EPOCH_W-1:0] ep[N];
  bit resetting[N];
  int reset_settle[N];
  bit flush_next[N];
  bit fault_next[N];

  // Reservation expected after a take, the one just made, and the one the
  // DUT corrects its egress sample for
  bit rsv_due;
  int rsv_due_ctx;
  int rsv_due_len;
  int rsv_due_words;
  bit rsv_seen;
  int rsv_seen_ctx;
  int rsv_seen_words;
  bit rsv_late;
  int rsv_late_ctx;
  int rsv_late_words;

  // Bookkeeping
  longint cycle;
  longint phase_ref;
  longint last_issue;
  longint last_grant;
  int errors;
  int test_errors;
  int issues[N];
  int grants[N];
  int faults[N];
  longint qr_cycles[N];
  int qr_job_max[N];
  int frame_log[$];
  int qr_log[$];
  int frame_single[$];
  longint frame_next;
  bit [3:0] elig_hist[N];
  int frame_why[$];
  longint egress_short[N];
  int why_acc;
  int missed;
  bit check_missed;

  task automatic error(string text);
    if (errors < 30) begin
      $display("ERROR %0t cycle %0d: %s", $time, cycle, text);
    end
    errors++;
  endtask

  function automatic int bits_of(mod_e mod);
    return mod == MOD_QPSK ? 1 : mod == MOD_QAM16 ? 2 : 3;
  endfunction

  // Words of a group from the egress section of the interface specification
  function automatic int group_words(int len, mode_t mode);
    int bits;
    bits = len * int'(mode.nt) * 2 * bits_of(mode.mod);
    return (bits + 31) / 32;
  endfunction

  // A priori LLRs of a vector and of a whole block, from its descriptor
  function automatic int vector_llrs(mode_t mode);
    return int'(mode.nt) * 2 * bits_of(mode.mod);
  endfunction

  function automatic int block_llrs(int c, int n);
    return blk_desc_len[c][n] * vector_llrs(blk_mode[c][n]);
  endfunction

  function automatic int beats_of(int llrs);
    return (llrs + LLR_PER_BEAT - 1) / LLR_PER_BEAT;
  endfunction

  // Stored beats ahead of the claim, as the scheduler sees them now
  function automatic int apr_have(int c);
    return (int'(apr_stored[c]) - apr_claim[c]) & (CNT_MOD - 1);
  endfunction

  // The a priori block paired with block n is known to be wrong
  function automatic bit apr_wrong(int c, int n);
    int total;
    total = beats_of(block_llrs(c, n));
    if (apr_end_valid[c]) begin
      return int'(apr_end_llrs[c]) != block_llrs(c, n);
    end
    return ((int'(apr_stored[c]) - apr_start[c]) & (CNT_MOD - 1)) > total;
  endfunction

  // Beats that the head group of block n claims
  function automatic int apr_need(int c, int n, grp_desc_t head);
    if (head.blk_last) begin
      return apr_start[c] + beats_of(block_llrs(c, n)) - apr_claim[c];
    end
    return int'(head.len) * vector_llrs(blk_mode[c][n]) / LLR_PER_BEAT;
  endfunction

  function automatic bit apr_ready(int c, int n, grp_desc_t head);
    if (!blk_mode[c][n].apri) begin
      return 1'b1;
    end
    if (apr_wrong(c, n) || apr_have(c) < apr_need(c, n, head)) begin
      return 1'b0;
    end
    return !head.blk_last || apr_end_valid[c];
  endfunction

  function automatic void head_of(int c, output bit valid, output grp_desc_t desc);
    int n;
    int len;
    n = ing_blk[c];
    desc = '0;
    valid = 1'b0;
    if (ing_gate[c] && n < blocks_defined[c]) begin
      len = blk_ing_len[c][n] - ing_off[c];
      if (len > GROUP_MAX) begin
        len = GROUP_MAX;
      end
      valid = cfg_ahead[c] == 0 || ing_taken[c] + len <= src_arrived[c];
      desc.len = GRP_LEN_W'(len);
      desc.blk_last = ing_off[c] + len == blk_ing_len[c][n];
    end
  endfunction

  function automatic bit qr_holds(int c);
    foreach (qr_queue[i]) begin
      if (qr_queue[i].ctx == c) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Model state after a global reset
  task automatic model_reset();
    rsv_due  = 1'b0;
    rsv_seen = 1'b0;
    rsv_late = 1'b0;
    for (int c = 0; c < N; c++) begin
      flush_context(c);
      ing_stale[c] = 0;
      hidden_shown[c] = 0;
      egr_used[c] = 0;
      st[c] = CTX_DISABLED;
      ep[c] = '0;
      resetting[c] = 0;
      flush_next[c] = 0;
      fault_next[c] = 0;
      issues[c] = 0;
      grants[c] = 0;
      faults[c] = 0;
      pops[c] = 0;
      apr_faults[c] = 0;
      qr_cycles[c] = 0;
      qr_job_max[c] = 0;
      egr_withheld[c] = 1'b0;
      drain_rate[c] = 4;
      drain_credit[c] = 0;
      withhold_left[c] = 0;
      withhold_wait[c] = 0;
      if (cfg_withhold_gap_max[c] > 0) begin
        withhold_wait[c] = int'(rand_range(cfg_withhold_gap_min[c], cfg_withhold_gap_max[c]));
      end
      for (int k = 0; k < EGR_DELAY; k++) begin
        egr_hist[c][k] = cfg_egr_cap[c];
      end
    end
    qr_queue.delete();
    releases.delete();
    qr_done_next = 0;
    phase_ref = -1;
    last_issue = -100;
    last_grant = -100;
    frame_log.delete();
    frame_single.delete();
    frame_why.delete();
    why_acc = 0;
    qr_log.delete();
    missed = 0;
    for (int c = 0; c < N; c++) begin
      elig_hist[c] = '0;
      egress_short[c] = 0;
    end
  endtask

  // Context flush, as jmd_ctx sends it once the context is idle
  task automatic flush_context(int c);
    src_sent_vectors[c] = 0;
    src_arrived[c] = 0;
    src_arrivals[c].delete();
    ing_taken[c] = 0;
    ing_blk[c]   = 0;
    ing_off[c]   = 0;
    ing_hide[c]  = 0;
    rd_active[c] = 0;
    job_next[c]  = 0;
    job_wait[c]  = 0;
    job_held[c]  = 0;
    for (int b = 0; b < 2; b++) begin
      bk_state[c][b] = BANK_FREE;
      bk_blk[c][b] = -1;
      bk_drain_timer[c][b] = 0;
    end
    for (int n = 0; n < MAX_BLOCKS; n++) begin
      blk_issued[c][n] = 0;
    end
    src_blk[c] = 0;
    src_sent[c] = 0;
    src_stored[c] = 0;
    src_open[c] = 0;
    src_ends[c].delete();
    apr_claim[c] = 0;
    apr_start[c] = 0;
  endtask

  // Why a context could not start a group this cycle, from the inputs the
  // DUT sees now, or WHY_NONE when it could. With own_space set the egress
  // check takes the context's own free words, without the DUT's allowance
  // for another context's reservation in flight.
  localparam int WHY_NONE = 0;
  localparam int WHY_GROUP = 1;
  localparam int WHY_STATE = 2;
  localparam int WHY_BANK = 3;
  localparam int WHY_LENGTH = 4;
  localparam int WHY_EGRESS = 5;
  localparam int WHY_APRI = 6;
  localparam int WHY_COUNT = 7;
  // Not a reason: the context's own space sufficed but the DUT's view did not
  localparam int WHY_SEEN_SHORT = 7;

  function automatic int ineligible_why(int c, bit own_space);
    bit valid;
    grp_desc_t head;
    int n;
    int pos;
    head_of(c, valid, head);
    n   = ing_blk[c];
    pos = ing_off[c];
    if (!valid) begin
      return WHY_GROUP;
    end
    if (ctx_state[c] != CTX_RUNNING && ctx_state[c] != CTX_DRAINING) begin
      return WHY_STATE;
    end
    if (bank_info[c][n%2].state != BANK_READY || bk_blk[c][n%2] != n) begin
      return WHY_BANK;
    end
    if (pos + int'(head.len) > blk_desc_len[c][n]
        || (head.blk_last && pos + int'(head.len) != blk_desc_len[c][n])) begin
      return WHY_LENGTH;
    end
    if (group_words(int'(head.len), blk_mode[c][n]) > (own_space ? avail_own(c) : avail_seen(c))) begin
      return WHY_EGRESS;
    end
    if (!apr_ready(c, n, head)) begin
      return WHY_APRI;
    end
    return WHY_NONE;
  endfunction

  function automatic bit eligible_now(int c);
    return ineligible_why(c, 1'b0) == WHY_NONE;
  endfunction

  // Egress space as the DUT judges it. Its reservation shows in egr_avail
  // only after its next eligibility sample, so it takes the words in flight
  // off itself: all of them for the reserving context, and a page per 16 for
  // the others, which may lose shared pages.
  function automatic int avail_seen(int c);
    int late;
    late = 0;
    if (rsv_late) begin
      late = (c == rsv_late_ctx) ? rsv_late_words : 16 * ((rsv_late_words + 15) / 16);
    end
    return int'(egr_avail[c]) > late ? int'(egr_avail[c]) - late : 0;
  endfunction

  function automatic int avail_own(int c);
    int late;
    late = rsv_late && c == rsv_late_ctx ? rsv_late_words : 0;
    return int'(egr_avail[c]) > late ? int'(egr_avail[c]) - late : 0;
  endfunction

  task automatic observe();
    bit any_eligible;
    bit pop_taken;

    rsv_late = rsv_seen;
    rsv_late_ctx = rsv_seen_ctx;
    rsv_late_words = rsv_seen_words;

    // Busy flag: high while the context has vectors of a group left
    for (int c = 0; c < N; c++) begin
      if (ctx_busy[c] != rd_active[c]) begin
        error($sformatf(
              "context %0d busy %0b with a group %0sin progress",
              c,
              ctx_busy[c],
              rd_active[c] ? "" : "not "
              ));
      end
    end

    // A frame start without an issue while a context was eligible over the
    // three cycles before it, which the DUT looks at, is a missed slot
    any_eligible = 1'b0;
    for (int c = 0; c < N; c++) begin
      elig_hist[c] = {elig_hist[c][2:0], eligible_now(c)};
      if (ineligible_why(c, 1'b1) == WHY_EGRESS) begin
        egress_short[c]++;
      end
      if (elig_hist[c][3:1] == 3'b111) begin
        any_eligible = 1'b1;
      end
    end
    if (check_missed && phase_ref >= 0 && cycle % FRAME_CYCLES == phase_ref && !rd_valid
        && any_eligible) begin
      missed++;
      if (missed <= 5) begin
        error("frame without an issue while a group was eligible");
      end
    end

    // Groups cut short when their context stops. The scheduler decides each
    // vector in the cycle before the frame starts, so a context that stops
    // in the frame's first cycle loses only that vector's read, and the rest
    // of its group goes at the next decision.
    if (phase_ref >= 0 && cycle % FRAME_CYCLES == phase_ref) begin
      for (int c = 0; c < N; c++) begin
        if (rd_active[c] && !ran_before[c]) begin
          rd_active[c] = 1'b0;
        end else if (rd_active[c] && ctx_state[c] != CTX_RUNNING && ctx_state[c] != CTX_DRAINING)
        begin
          rd_left[c]--;
          if (rd_left[c] == 0) begin
            rd_active[c] = 1'b0;
          end
        end
      end
    end

    // Egress reservation, from registers in the cycle after the take
    rsv_seen = 1'b0;
    if (rsv_due) begin
      if (!egr_rsv || int'(egr_rsv_ctx) != rsv_due_ctx) begin
        error("take without an egress reservation in the next cycle");
      end else begin
        if (int'(egr_rsv_words) != rsv_due_words) begin
          error($sformatf(
                "reserved %0d words for a %0d-vector group, expected %0d",
                egr_rsv_words,
                rsv_due_len,
                rsv_due_words
                ));
        end
        if (rsv_due_words > cfg_egr_cap[rsv_due_ctx] - egr_used[rsv_due_ctx]) begin
          error($sformatf(
                "reservation of %0d words with %0d free",
                rsv_due_words,
                cfg_egr_cap[rsv_due_ctx] - egr_used[rsv_due_ctx]
                ));
        end
        egr_used[rsv_due_ctx] += rsv_due_words;
        releases.push_back('{
                           cycle + longint'(rsv_due_len) * FRAME_CYCLES + longint'(cfg_egr_latency),
                           rsv_due_ctx, rsv_due_words});
        rsv_seen = 1'b1;
        rsv_seen_ctx = rsv_due_ctx;
        rsv_seen_words = rsv_due_words;
      end
    end else if (egr_rsv) begin
      error("egress reservation without a take");
    end
    rsv_due = 1'b0;

    // A priori fault: the context's next block is flagged and its a priori
    // block is already known to be wrong
    if (apr_fault) begin
      int c;
      int n;
      c = int'(apr_fault_ctx);
      n = ing_blk[c];
      if (n >= blocks_defined[c] || !blk_mode[c][n].apri || !apr_wrong(c, n)) begin
        error($sformatf("a priori fault for context %0d whose block %0d is in order", c, n));
      end
      if (st[c] == CTX_FAULTED || apr_faults[c] != 0) begin
        error($sformatf("second a priori fault for context %0d", c));
      end
      if (rd_active[c]) begin
        error($sformatf("a priori fault for context %0d with a group in progress", c));
      end
      apr_faults[c]++;
      fault_next[c] = 1'b1;
    end

    // Group take
    pop_taken = 1'b0;
    if (grp_take) begin
      int c;
      bit valid;
      grp_desc_t head;
      c = int'(grp_take_ctx);
      head_of(c, valid, head);
      if (!grp_valid[c] || hidden_shown[c]) begin
        error($sformatf("take of context %0d without a visible group", c));
      end else if (!valid || head != grp_desc[c]) begin
        error($sformatf("take of context %0d does not match its head group", c));
      end
      if (!rd_valid || rd_tag.ctx != grp_take_ctx || !rd_tag.grp_first) begin
        error("take without the group's first vector");
      end
      if (rd_active[c]) begin
        error($sformatf("take of context %0d while its previous group is unfinished", c));
      end
      rsv_due = 1'b1;
      rsv_due_ctx = c;
      rsv_due_len = int'(head.len);
      rsv_due_words = group_words(int'(head.len), blk_mode[c][ing_blk[c]]);

      // A flagged group takes only stored beats, and its block's last group
      // also needs the block end, which leaves with the take
      if (valid && blk_mode[c][ing_blk[c]].apri) begin
        int n;
        int need;
        int have;
        n = ing_blk[c];
        need = apr_need(c, n, head);
        have = apr_have(c);
        if (!head.blk_last && int'(head.len) != GROUP_MAX) begin
          error($sformatf(
                "context %0d flagged group of %0d vectors before the block end", c, head.len));
        end
        if (have < need) begin
          error($sformatf(
                "context %0d block %0d group needs %0d a priori beats, %0d stored past the claim",
                c,
                n,
                need,
                have
                ));
        end
        if (apr_wrong(c, n)) begin
          error($sformatf("context %0d block %0d issued with a wrong a priori block", c, n));
        end
        if (head.blk_last) begin
          if (!apr_end_valid[c] || int'(apr_end_llrs[c]) != block_llrs(c, n)) begin
            error($sformatf("context %0d block %0d ends without its a priori block end", c, n));
          end
          if (!apr_pop || int'(apr_pop_ctx) != c) begin
            error($sformatf("context %0d block %0d last group without a pop", c, n));
          end else if (src_ends[c].size() == 0) begin
            error($sformatf("context %0d pop with no block end", c));
          end else begin
            void'(src_ends[c].pop_front());
            pops[c]++;
          end
          pop_taken = 1'b1;
        end
        apr_claim[c] += need;
        if (head.blk_last) begin
          apr_start[c] = apr_claim[c];
        end
      end
      rd_active[c] = 1'b1;
      rd_blk[c] = ing_blk[c];
      rd_len[c] = int'(head.len);
      rd_left[c] = int'(head.len);
      rd_grp_blk_last[c] = head.blk_last;
      ing_off[c] += int'(head.len);
      ing_taken[c] += int'(head.len);
      if (head.blk_last) begin
        ing_blk[c]++;
        ing_off[c] = 0;
      end
      // Takes leave on even cycles, so the ingress shows the next head, or
      // none, from the third cycle after the take
      ing_hide[c] = int'(rand_below(3)) + 1;
      ing_stale[c] = cfg_hide_stale && rand_below(2) == 1;
      ing_stale_desc[c] = head;
    end
    if (apr_pop && !pop_taken) begin
      error($sformatf("pop for context %0d without a flagged block's last group", apr_pop_ctx));
    end
    for (int c = 0; c < N; c++) begin
      ran_before[c] = ctx_state[c] == CTX_RUNNING || ctx_state[c] == CTX_DRAINING;
    end

    // Vector issue
    if (rd_valid) begin
      int c;
      int n;
      bit first;
      bit last;
      c = int'(rd_tag.ctx);
      n = rd_blk[c];
      if (phase_ref < 0) begin
        phase_ref  = cycle % FRAME_CYCLES;
        frame_next = cycle;
      end else if (cycle % FRAME_CYCLES != phase_ref) begin
        error("issue outside the frame's first cycle");
      end
      if (cycle - last_issue < FRAME_CYCLES) begin
        error("two issues within one frame");
      end
      last_issue = cycle;
      if (!rd_active[c]) begin
        error($sformatf("issue for context %0d with no group taken", c));
      end else begin
        first = rd_left[c] == rd_len[c];
        last  = rd_left[c] == 1;
        if (rd_tag.grp_first != first || rd_tag.grp_last != last
            || rd_tag.blk_last != (last && rd_grp_blk_last[c])) begin
          error($sformatf(
                "context %0d group flags %b%b%b",
                c,
                rd_tag.grp_first,
                rd_tag.grp_last,
                rd_tag.blk_last
                ));
        end
        if (int'(rd_tag.seq) != n % 16 || int'(rd_tag.bank) != n % 2) begin
          error($sformatf(
                "context %0d tag seq %0d bank %0d for block %0d", c, rd_tag.seq, rd_tag.bank, n));
        end
        if (rd_tag.epoch != ep[c]) begin
          error($sformatf("context %0d tag epoch %0d, context epoch %0d", c, rd_tag.epoch, ep[c]));
        end
        if (rd_tag.nt != blk_mode[c][n].nt || rd_tag.mod != blk_mode[c][n].mod
            || rd_tag.k != blk_mode[c][n].k || rd_tag.apri != blk_mode[c][n].apri) begin
          error($sformatf("context %0d tag mode does not match block %0d", c, n));
        end
        if (bank_info[c][n%2].state != BANK_READY || bk_blk[c][n%2] != n
            || int'(bank_info[c][n%2].seq) != n % 16) begin
          error($sformatf("context %0d block %0d issued from a bank that is not ready for it", c, n
                ));
        end
        if (ctx_state[c] != CTX_RUNNING && ctx_state[c] != CTX_DRAINING) begin
          error($sformatf("issue for context %0d in state %s", c, ctx_state[c].name()));
        end
        blk_issued[c][n]++;
        if (blk_issued[c][n] > blk_desc_len[c][n]) begin
          error($sformatf(
                "context %0d block %0d issued past its length %0d", c, n, blk_desc_len[c][n]));
        end
        rd_left[c]--;
        if (rd_left[c] == 0) begin
          rd_active[c] = 1'b0;
        end
      end
      issues[c]++;
    end

    // Frame log, one entry per frame from the first issue on. frame_why
    // holds a bit per reason for each of contexts 0 to 3 that was not
    // eligible in some cycle of the frame, a byte per context.
    if (phase_ref >= 0 && cycle == frame_next) begin
      if (frame_log.size() > 0) begin
        frame_why.push_back(why_acc);
      end
      why_acc = 0;
      frame_log.push_back(rd_valid ? int'(rd_tag.ctx) : -1);
      frame_single.push_back(int'(rd_valid && rd_tag.grp_first && rd_tag.grp_last));
      frame_next += FRAME_CYCLES;
    end
    if (phase_ref >= 0) begin
      for (int c = 0; c < 4 && c < N; c++) begin
        int why;
        why = ineligible_why(c, 1'b1);
        if (why == WHY_NONE && ineligible_why(c, 1'b0) == WHY_EGRESS) begin
          why = WHY_SEEN_SHORT;
        end
        if (why != WHY_NONE) begin
          why_acc |= 1 << (8 * c + why);
        end
      end
    end

    // QR grant
    if (qr_grant != bank_load) begin
      error("grant and bank load differ");
    end
    if (qr_grant) begin
      int c;
      int j;
      c = int'(qr_grant_ctx);
      j = job_next[c];
      if (!qr_ready) begin
        error("grant while the QR engine is not ready");
      end
      if (cycle - last_grant < 4) begin
        error($sformatf("grant %0d cycles after the last one", cycle - last_grant));
      end
      last_grant = cycle;
      if (ctx_state[c] != CTX_RUNNING) begin
        error($sformatf("grant to context %0d in state %s", c, ctx_state[c].name()));
      end
      if (!job_valid[c]) begin
        error($sformatf("grant to context %0d without a job", c));
      end
      if (bank_info[c][j%2].state != BANK_FREE && bank_info[c][j%2].state != BANK_DRAINING) begin
        error($sformatf("grant to context %0d into a %s bank", c, bank_info[c][j%2].state.name()));
      end
      if (bank_load_ctx != qr_grant_ctx || int'(bank_load_bank) != j % 2
          || int'(bank_load_seq) != j % 16 || int'(bank_load_len) != blk_desc_len[c][j]
          || bank_load_mode != blk_mode[c][j]) begin
        error($sformatf("bank load fields for context %0d job %0d", c, j));
      end
      if (job_valid[c] && st[c] == CTX_RUNNING) begin
        bk_state[c][j%2] = BANK_LOADING;
        bk_blk[c][j%2]   = j;
        qr_queue.push_back('{c, j % 2, j, int'(rand_range(cfg_qr_min, cfg_qr_max)), -1});
        job_next[c]++;
        if (cfg_fetch_at_start) begin
          job_held[c] = 1'b1;
        end else begin
          job_wait[c] = int'(rand_range(cfg_fetch_min, cfg_fetch_max));
        end
      end
      grants[c]++;
    end

    // Bank drain
    if (bank_drain) begin
      int c;
      int b;
      c = int'(bank_drain_ctx);
      b = int'(bank_drain_bank);
      if (bk_state[c][b] != BANK_READY) begin
        error($sformatf("drain of context %0d bank %0d in state %s", c, b, bk_state[c][b].name()));
      end else if (blk_issued[c][bk_blk[c][b]] != blk_ing_len[c][bk_blk[c][b]]) begin
        error($sformatf("drain of context %0d block %0d before its last vector", c, bk_blk[c][b]));
      end
      bk_state[c][b] = BANK_DRAINING;
      bk_drain_timer[c][b] = int'(rand_range(cfg_drain_min, cfg_drain_max));
    end

    // Length fault: the context's head group must overrun or underrun its block
    if (len_fault) begin
      int c;
      bit valid;
      grp_desc_t head;
      int n;
      c = int'(len_fault_ctx);
      n = ing_blk[c];
      head_of(c, valid, head);
      if (!valid || !(ing_off[c] + int'(head.len) > blk_desc_len[c][n]
          || (head.blk_last && ing_off[c] + int'(head.len) < blk_desc_len[c][n]))) begin
        error($sformatf("length fault for context %0d whose head group is in bounds", c));
      end
      if (st[c] == CTX_FAULTED) begin
        error($sformatf("second length fault for context %0d", c));
      end
      faults[c]++;
      fault_next[c] = 1'b1;
    end
  endtask

  // Model time step
  task automatic advance();
    // Contexts
    for (int c = 0; c < N; c++) begin
      if (fault_next[c] && (st[c] == CTX_RUNNING || st[c] == CTX_DRAINING)) begin
        st[c] = CTX_FAULTED;
      end
      fault_next[c] = 1'b0;
      if (req_reset[c] && st[c] != CTX_RESETTING) begin
        st[c] = CTX_RESETTING;
        ep[c]++;
        resetting[c] = 1'b1;
        reset_settle[c] = SETTLE;
      end else if (req_drain[c] && st[c] == CTX_RUNNING) begin
        st[c] = CTX_DRAINING;
      end else if (req_enable[c] && st[c] == CTX_DISABLED) begin
        st[c] = CTX_RUNNING;
      end
      req_reset[c]  = 1'b0;
      req_drain[c]  = 1'b0;
      req_enable[c] = 1'b0;
      flush_next[c] = 1'b0;
      if (resetting[c]) begin
        if (reset_settle[c] > 0) begin
          reset_settle[c]--;
        end else if (!ctx_busy[c] && !qr_holds(c)) begin
          flush_next[c] = 1'b1;
          flush_context(c);
          resetting[c] = 1'b0;
          st[c] = CTX_DISABLED;
        end
      end
    end

    // A priori source
    for (int c = 0; c < N; c++) begin
      int k;
      bit send;
      bit last;
      bit ends;
      k = src_blk[c];
      send = (st[c] == CTX_RUNNING || st[c] == CTX_DRAINING) && k < apr_blocks[c]
          && src_stored[c] < src_limit[c] && src_stored[c] - apr_claim[c] < src_space[c];
      if (send) begin
        send = int'(rand_below(100)) < src_rate[c];
      end
      if (send) begin
        last = src_sent[c] + 1 == beats_of(apr_len[c][k]);
        ends = last && apr_tlast[c][k];
        if (!ends || src_ends[c].size() < APR_ENDS_MAX) begin
          src_open[c] += ends ? apr_len[c][k] - LLR_PER_BEAT * src_sent[c] : LLR_PER_BEAT;
          src_stored[c]++;
          src_sent[c]++;
          if (ends) begin
            src_ends[c].push_back(src_open[c]);
            src_open[c] = 0;
          end
          if (last) begin
            src_blk[c]++;
            src_sent[c] = 0;
          end
        end
      end
    end

    // Ingress head visibility after a take
    for (int c = 0; c < N; c++) begin
      if (ing_hide[c] > 0) begin
        ing_hide[c]--;
      end
    end

    // Sample source held to a number of vectors ahead of the issue
    for (int c = 0; c < N; c++) begin
      if (cfg_ahead[c] > 0 && cycle % 2 == 0 && src_sent_vectors[c] < issues[c] + cfg_ahead[c]) begin
        src_sent_vectors[c]++;
        src_arrivals[c].push_back(cycle + longint'(cfg_arrive_latency));
      end
      while (src_arrivals[c].size() > 0 && src_arrivals[c][0] <= cycle) begin
        void'(src_arrivals[c].pop_front());
        src_arrived[c]++;
      end
    end

    // Banks
    for (int c = 0; c < N; c++) begin
      for (int b = 0; b < 2; b++) begin
        if (bk_drain_timer[c][b] > 0) begin
          bk_drain_timer[c][b]--;
          if (bk_drain_timer[c][b] == 0 && bk_state[c][b] == BANK_DRAINING) begin
            bk_state[c][b] = BANK_FREE;
          end
        end
      end
    end

    // QR engine: the head job runs and writes back once its bank has drained
    qr_done_next = 1'b0;
    qr_log.push_back(qr_queue.size() > 0 ? qr_queue[0].ctx : -1);
    if (qr_queue.size() > 0) begin
      if (qr_queue[0].started < 0) begin
        qr_queue[0].started = int'(cycle);
        // The job queue fetches the next channel block once the engine has
        // read this one
        if (job_held[qr_queue[0].ctx]) begin
          job_held[qr_queue[0].ctx] = 1'b0;
          job_wait[qr_queue[0].ctx] = int'(rand_range(cfg_fetch_min, cfg_fetch_max));
        end
      end
      if (qr_queue[0].cycles > 0) begin
        qr_queue[0].cycles--;
      end
      if (qr_queue[0].cycles == 0 && bk_drain_timer[qr_queue[0].ctx][qr_queue[0].bank] == 0) begin
        int c;
        int b;
        c = qr_queue[0].ctx;
        b = qr_queue[0].bank;
        if (bk_state[c][b] == BANK_LOADING && bk_blk[c][b] == qr_queue[0].blk) begin
          bk_state[c][b] = BANK_READY;
          qr_done_next = 1'b1;
          qr_done_ctx_next = c;
          qr_done_cycles_next = int'(cycle) - qr_queue[0].started + 1;
          if (qr_done_cycles_next > qr_job_max[c]) begin
            qr_job_max[c] = qr_done_cycles_next;
          end
          if (qr_done_cycles_next > 1023) begin
            qr_done_cycles_next = 1023;
          end
          qr_cycles[c] += longint'(qr_done_cycles_next);
        end
        void'(qr_queue.pop_front());
      end
    end

    // Job fetch
    for (int c = 0; c < N; c++) begin
      if (job_wait[c] > 0) begin
        job_wait[c]--;
      end
    end

    // Egress releases in order per context, and the space the DUT sees two
    // cycles later
    withhold_step();
    for (int i = 0; i < releases.size(); i++) begin
      int c;
      c = releases[i].ctx;
      if (releases[i].due <= cycle && !egr_withheld[c] && drain_credit[c] >= 256 * releases[i].words
          ) begin
        drain_credit[c] -= 256 * releases[i].words;
        egr_used[c] -= releases[i].words;
        releases.delete(i);
        i--;
      end else if (cfg_withhold_kind == 2) begin
        // Words leave in order, so a release held back holds the later ones
        egr_withheld[c] = 1'b1;
      end
    end
    for (int c = 0; c < N; c++) begin
      for (int k = EGR_DELAY - 1; k > 0; k--) begin
        egr_hist[c][k] = egr_hist[c][k-1];
      end
      egr_hist[c][0] = cfg_egr_cap[c] - egr_used[c];
    end
  endtask

  // Decoders that keep egress words from being read out, so that a
  // context's space comes back late. Kind 1 withholds every release of the
  // context for 300 to 6,000 cycles after a random gap. Kind 2 reads the
  // context's words out at a rate that moves by a random walk between 0 and
  // 1/32 word per cycle, in steps of 1/256 word. A gap range of 0 to 0
  // leaves the context's releases as they fall due.
  task automatic withhold_step();
    for (int c = 0; c < N; c++) begin
      egr_withheld[c] = 1'b0;
      if (cfg_withhold_kind != 2 || cfg_withhold_gap_max[c] == 0) begin
        drain_credit[c] = 256 * 1024;
      end
      if (cfg_withhold_kind == 0 || cfg_withhold_gap_max[c] == 0) begin
        continue;
      end

      // Bursts
      if (cfg_withhold_kind == 1) begin
        if (withhold_left[c] > 0) begin
          withhold_left[c]--;
          if (withhold_left[c] == 0) begin
            withhold_wait[c] = int'(rand_range(cfg_withhold_gap_min[c], cfg_withhold_gap_max[c]));
          end
        end else if (withhold_wait[c] > 0) begin
          withhold_wait[c]--;
        end else begin
          withhold_left[c] = int'(rand_range(300, 6000));
        end
        egr_withheld[c] = withhold_left[c] > 0;
        continue;
      end

      // Random walk of the read-out rate
      if (rand_below(16) == 0) begin
        drain_rate[c] += rand_below(2) == 1 ? 1 : -1;
        if (drain_rate[c] < 0) begin
          drain_rate[c] = 1;
        end
        if (drain_rate[c] > 8) begin
          drain_rate[c] = 7;
        end
      end
      // An idle decoder saves up at most 32 words of read-out
      drain_credit[c] += drain_rate[c];
      if (drain_credit[c] > 32 * 256) begin
        drain_credit[c] = 32 * 256;
      end
    end
  endtask

  // Drive the DUT inputs for the next cycle
  task automatic present();
    for (int c = 0; c < N; c++) begin
      bit valid;
      grp_desc_t head;
      int j;

      head_of(c, valid, head);
      hidden_shown[c] <= ing_hide[c] > 0;
      if (ing_hide[c] > 0) begin
        grp_valid[c] <= ing_stale[c];
        grp_desc[c]  <= ing_stale_desc[c];
      end else begin
        grp_valid[c] <= valid;
        grp_desc[c]  <= head;
      end

      for (int b = 0; b < 2; b++) begin
        bank_info_t info;
        info = '0;
        info.state = bk_state[c][b];
        if (bk_blk[c][b] >= 0) begin
          info.seq  = SEQ_W'(bk_blk[c][b]);
          info.len  = BLK_LEN_W'(blk_desc_len[c][bk_blk[c][b]]);
          info.mode = blk_mode[c][bk_blk[c][b]];
        end
        bank_info[c][b] <= info;
      end

      j = job_next[c];
      job_valid[c] <= (st[c] == CTX_RUNNING) && j < blocks_defined[c] && job_wait[c] == 0
          && !job_held[c];
      job[c] <= '{
          ctx: CTX_W'(c),
          epoch: ep[c],
          seq: SEQ_W'(j),
          bank: j[0],
          mode: blk_mode[c][j%MAX_BLOCKS]
      };
      job_len[c] <= BLK_LEN_W'(blk_desc_len[c][j%MAX_BLOCKS]);

      egr_avail[c] <= EGR_AVAIL_W'(egr_hist[c][EGR_DELAY-1] > 63 ? 63 : egr_hist[c][EGR_DELAY-1]);

      ctx_state[c] <= st[c];
      ctx_epoch[c] <= ep[c];
      ctx_flush[c] <= flush_next[c];

      // jmd_apri empties a context at the end of its flush cycle
      if (!flush_next[c]) begin
        apr_stored[c] <= APR_CNT_W'(src_stored[c]);
        apr_end_valid[c] <= src_ends[c].size() != 0;
        apr_end_llrs[c] <= src_ends[c].size() != 0 ? APR_LLRS_W'(src_ends[c][0]) : '0;
      end
    end
    qr_ready <= qr_queue.size() < QR_SLOTS;
    qr_done <= qr_done_next;
    qr_done_ctx <= CTX_W'(qr_done_ctx_next);
    qr_done_cycles <= QR_CYCLES_W'(qr_done_cycles_next);
  endtask

  // The models update their own state at once, and drive the DUT inputs
  // with nonblocking assignments only
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      cycle++;
      observe();
      advance();
    end
    present();
  end
  /* verilator lint_on BLKSEQ */

  // Test setup helpers

  // Flag blocks of a context with the given chance in percent, and let the
  // decoder send an a priori block of the right length for each
  task automatic flag_blocks(int c, int percent);
    int k;
    k = 0;
    for (int n = 0; n < blocks_defined[c]; n++) begin
      blk_mode[c][n].apri = int'(rand_below(100)) < percent;
      if (blk_mode[c][n].apri) begin
        apr_len[c][k]   = block_llrs(c, n);
        apr_tlast[c][k] = 1'b1;
        k++;
      end
    end
    apr_blocks[c] = k;
  endtask
  function automatic mode_t make_mode(int nt, mod_e mod, kmode_e k);
    mode_t mode;
    mode = '0;
    mode.nr = NR_W'(NR_MAX);
    mode.nt = NT_W'(nt);
    mode.mod = mod;
    mode.k = k;
    mode.llr_scale = 8'd16;
    mode.clamp = 7'd127;
    return mode;
  endfunction

  function automatic mode_t some_mode(int c, int n);
    int nt;
    nt = 2 + (c + n) % (NT_MAX - 1);
    return make_mode(nt, mod_e'((c + 2 * n) % 3), kmode_e'(n % 2));
  endfunction

  // Block lengths: kind 0 multiples of 16 from 96 to 208, kind 1 lengths
  // from 96 to 208 that are not multiples of 16, kind 2 a given length
  task automatic define_blocks(int c, int count, int kind, int fixed_len, bit vary_mode);
    blocks_defined[c] = count;
    for (int n = 0; n < count; n++) begin
      int len;
      if (kind == 0) begin
        len = 16 * int'(rand_range(6, 13));
      end else if (kind == 1) begin
        len = int'(rand_range(96, 208));
        if (len % 16 == 0) begin
          len++;
        end
      end else begin
        len = fixed_len;
      end
      blk_ing_len[c][n] = len;
      blk_desc_len[c][n] = len;
      blk_mode[c][n] = vary_mode ? some_mode(c, n) : make_mode(NT_MAX, MOD_QAM64, K_16);
    end
  endtask

  task automatic setup_defaults();
    for (int c = 0; c < N; c++) begin
      blocks_defined[c] = 0;
      ing_gate[c] = 1'b1;
      cfg_egr_cap[c] = 1024;
      weight[c] = 5'd1;
      rate[c] = 8'd0;
      ceil_share[c] = 8'd0;
      cfg_withhold_gap_min[c] = 0;
      cfg_withhold_gap_max[c] = 0;
      cfg_ahead[c] = 0;
      req_enable[c] = 1'b0;
      req_reset[c] = 1'b0;
      req_drain[c] = 1'b0;
      apr_blocks[c] = 0;
      src_rate[c] = 100;
      src_space[c] = 192;
      src_limit[c] = 1 << 30;
      for (int n = 0; n < MAX_BLOCKS; n++) begin
        blk_ing_len[c][n] = 1;
        blk_desc_len[c][n] = 1;
        blk_mode[c][n] = make_mode(2, MOD_QPSK, K_4);
        apr_len[c][n] = 0;
        apr_tlast[c][n] = 1'b1;
      end
    end
    cfg_qr_min = 150;
    cfg_qr_max = 384;
    cfg_fetch_min = 40;
    cfg_fetch_max = 200;
    cfg_fetch_at_start = 1'b0;
    cfg_drain_min = 300;
    cfg_drain_max = 450;
    cfg_egr_latency = 400;
    cfg_withhold_kind = 0;
    cfg_hide_stale = 1'b1;
    cfg_arrive_latency = 8;
    check_missed = 1'b1;
  endtask

  task automatic global_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
  endtask

  task automatic enable(int c);
    req_enable[c] = 1'b1;
  endtask

  task automatic run_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_disabled(int c, int limit);
    for (int t = 0; t < limit && st[c] != CTX_DISABLED; t++) begin
      @(negedge clk);
    end
  endtask

  task automatic begin_test(string name);
    $display("-- %s", name);
    test_errors = errors;
  endtask

  task automatic end_test(string name);
    $display("   %s: %0d errors", name, errors - test_errors);
  endtask

  // Frames without an issue between the first and the last issue
  function automatic int bubbles_between(int from, int upto);
    int count;
    count = 0;
    for (int f = from; f < upto && f < frame_log.size(); f++) begin
      if (frame_log[f] < 0) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int last_issue_frame();
    for (int f = frame_log.size() - 1; f >= 0; f--) begin
      if (frame_log[f] >= 0) begin
        return f;
      end
    end
    return -1;
  endfunction

  // Slot shares over every window of WINDOW_FRAMES frames starting at or
  // after frame 'from'. Returns the worst deviations from 'expected'.
  task automatic window_shares(int from, real expected[N], int active, output real worst_pp,
                               output real worst_rel, output real min_share[N],
                               output real max_share[N], output int windows);
    int prefix[N][$];
    int total;
    worst_pp  = 0.0;
    worst_rel = 0.0;
    windows   = 0;
    for (int c = 0; c < N; c++) begin
      prefix[c].push_back(0);
      min_share[c] = 1.0;
      max_share[c] = 0.0;
    end
    total = frame_log.size() - from;
    for (int f = 0; f < total; f++) begin
      for (int c = 0; c < N; c++) begin
        prefix[c].push_back(prefix[c][f] + (frame_log[from+f] == c ? 1 : 0));
      end
    end
    for (int s = 0; s + WINDOW_FRAMES <= total; s++) begin
      windows++;
      for (int c = 0; c < active; c++) begin
        real share;
        real dev;
        share = real'(prefix[c][s+WINDOW_FRAMES] - prefix[c][s]) / real'(WINDOW_FRAMES);
        dev   = share > expected[c] ? share - expected[c] : expected[c] - share;
        if (dev * 100.0 > worst_pp) begin
          worst_pp = dev * 100.0;
        end
        if (expected[c] > 0.0 && dev / expected[c] > worst_rel) begin
          worst_rel = dev / expected[c];
        end
        if (share < min_share[c]) begin
          min_share[c] = share;
        end
        if (share > max_share[c]) begin
          max_share[c] = share;
        end
      end
    end
  endtask

  // Tests

  // Back-to-back one-vector groups of different contexts: every context has
  // two one-vector blocks whose banks are loaded before the groups appear.
  task automatic test_bubble_contexts();
    int first;
    int last;
    int bubbles;
    begin_test("one-vector groups of different contexts");
    setup_defaults();
    cfg_qr_min = 20;
    cfg_qr_max = 40;
    cfg_fetch_min = 1;
    cfg_fetch_max = 4;
    for (int c = 0; c < N; c++) begin
      define_blocks(c, 2, 2, 1, 1'b1);
      ing_gate[c] = 1'b0;
    end
    global_reset();
    for (int c = 0; c < N; c++) begin
      enable(c);
    end
    run_cycles(120 * N);
    for (int c = 0; c < N; c++) begin
      if (bank_info[c][0].state != BANK_READY || bank_info[c][1].state != BANK_READY) begin
        error($sformatf("context %0d banks were not loaded", c));
      end
      ing_gate[c] = 1'b1;
    end
    run_cycles(8 * N + 40);
    first = 0;
    last = last_issue_frame();
    bubbles = bubbles_between(first, last);
    if (last + 1 != 2 * N || bubbles != 0 || missed != 0) begin
      error($sformatf("%0d groups issued over %0d frames with %0d bubbles", 2 * N, last + 1, bubbles
            ));
    end
    for (int f = 1; f <= last; f++) begin
      if (frame_log[f] == frame_log[f-1]) begin
        error("same context twice in a row where another one was waiting");
      end
    end
    $display("   %0d one-vector groups in %0d frames, %0d bubbles", 2 * N, last + 1, bubbles);
    end_test("bubble_contexts");
  endtask

  // One context with blocks of 49, 49 and 1 vectors. A 49-vector block ends
  // in a one-vector group, which is followed by the next block's first group
  // or by a one-vector block. After a one-vector block the next block has to
  // wait for its bank, which the missed-frame check allows for.
  task automatic test_bubble_same_context(bit stale, bit flagged);
    int vectors;
    int expected;
    int seen;
    begin_test($sformatf(
               "one context, %0s of 49, 49 and 1 (%0s head after a take)",
               flagged ? "flagged blocks" : "blocks",
               stale ? "stale or missing" : "missing"
               ));
    setup_defaults();
    cfg_hide_stale = stale;
    cfg_qr_min = 10;
    cfg_qr_max = 24;
    cfg_fetch_min = 1;
    cfg_fetch_max = 4;
    cfg_drain_min = 10;
    cfg_drain_max = 20;
    define_blocks(0, 42, 2, 1, 1'b1);
    vectors  = 0;
    expected = 0;
    for (int n = 0; n < 42; n++) begin
      blk_ing_len[0][n]  = (n % 3 == 2) ? 1 : 49;
      blk_desc_len[0][n] = blk_ing_len[0][n];
      vectors += blk_ing_len[0][n];
      if (n < 41 && blk_ing_len[0][n] == 49) begin
        expected++;
      end
    end
    if (flagged) begin
      flag_blocks(0, 100);
    end
    ing_gate[0] = 1'b0;
    global_reset();
    enable(0);
    run_cycles(200);
    ing_gate[0] = 1'b1;
    run_cycles(vectors * 4 + 2000);
    seen = 0;
    for (int f = 0; f + 1 < frame_log.size(); f++) begin
      if (frame_single[f] != 0 && frame_log[f] == 0 && frame_log[f+1] == 0) begin
        seen++;
      end
    end
    if (issues[0] != vectors || missed != 0 || seen != expected || pops[0] != apr_blocks[0]) begin
      error($sformatf(
            "%0d of %0d vectors, %0d missed frames, %0d of %0d follow-ups",
            issues[0],
            vectors,
            missed,
            seen,
            expected
            ));
    end
    $display(
        "   %0d vectors, %0d one-vector groups followed at once by the same context, %0d missed frames",
        issues[0], seen, missed);
    end_test("bubble_same_context");
  endtask

  // Four backlogged contexts weighted 8:4:2:2
  task automatic test_fairness(int kind, output real worst_pp, output real worst_rel);
    real expected[N];
    real min_share[N];
    real max_share[N];
    int windows;
    int total_weight;
    int start_frame;
    int bubbles;
    begin_test($sformatf(
               "fairness 8:4:2:2, block lengths %0s multiples of 16", kind == 0 ? "all" : "never"));
    setup_defaults();
    for (int c = 0; c < 4; c++) begin
      define_blocks(c, MAX_BLOCKS, kind, 0, 1'b0);
    end
    weight[0] = 5'd8;
    weight[1] = 5'd4;
    weight[2] = 5'd2;
    weight[3] = 5'd2;
    total_weight = 16;
    global_reset();
    for (int c = 0; c < 4; c++) begin
      enable(c);
    end
    run_cycles(24 * WINDOW_CYCLES);
    for (int c = 0; c < N; c++) begin
      expected[c] = c < 4 ? real'(weight[c]) / real'(total_weight) : 0.0;
    end
    // Measure once every context has had its first block loaded
    start_frame = 2000;
    window_shares(start_frame, expected, 4, worst_pp, worst_rel, min_share, max_share, windows);
    bubbles = bubbles_between(start_frame, frame_log.size());
    for (int c = 0; c < 4; c++) begin
      $display("   context %0d weight %0d: share %5.2f%% to %5.2f%% (target %5.2f%%)", c,
               weight[c], 100.0 * min_share[c], 100.0 * max_share[c], 100.0 * expected[c]);
    end
    $display("   %0d sliding windows of %0d cycles, %0d idle frames of %0d, %0d missed", windows,
             WINDOW_CYCLES, bubbles, frame_log.size() - start_frame, missed);
    $display("   worst deviation %4.2f percentage points, %4.1f%% of the share", worst_pp,
             100.0 * worst_rel);
    if (windows < 20 * WINDOW_FRAMES) begin
      error("fairness run too short");
    end
    if (worst_pp > 3.0) begin
      error($sformatf("slot share off by %4.2f percentage points", worst_pp));
    end
    end_test("fairness");
  endtask

  // Context 0 committed to 25% while every other context floods, alone or
  // with contexts 1 and 2 committed to 25% as well
  task automatic test_commit(int committed, output real min_window, output real long_share);
    real expected  [N];
    real min_share [N];
    real max_share [N];
    real worst_pp;
    real worst_rel;
    int  windows;
    int  first;
    int  count;
    int  short_by;
    begin_test($sformatf("%0d of %0d flooding contexts committed to 25%%", committed, N));
    setup_defaults();
    for (int c = 0; c < N; c++) begin
      define_blocks(c, MAX_BLOCKS, 1, 0, 1'b0);
    end
    for (int c = 0; c < committed; c++) begin
      rate[c] = 8'd64;
    end
    global_reset();
    for (int c = 0; c < N; c++) begin
      enable(c);
    end
    run_cycles(14 * WINDOW_CYCLES);

    // At least a quarter of the slots since its first vector, at every frame
    first = -1;
    count = 0;
    short_by = 0;
    for (int f = 0; f < frame_log.size(); f++) begin
      if (first < 0 && frame_log[f] == 0) begin
        first = f;
      end
      if (first >= 0) begin
        if (frame_log[f] == 0) begin
          count++;
        end
        if (4 * count < f - first + 1 && (f - first + 1) - 4 * count > short_by) begin
          short_by = (f - first + 1) - 4 * count;
        end
      end
    end
    long_share = real'(count) / real'(frame_log.size() - first);
    for (int c = 0; c < N; c++) begin
      expected[c] = 0.25;
    end
    window_shares(first, expected, 1, worst_pp, worst_rel, min_share, max_share, windows);
    min_window = min_share[0];
    $display("   share since its first vector %5.2f%%, over %0d windows %5.2f%% to %5.2f%%",
             100.0 * long_share, windows, 100.0 * min_share[0], 100.0 * max_share[0]);
    if (short_by > 0) begin
      error($sformatf("committed context fell %0d slots behind 25%%", short_by));
    end
    if (min_share[0] < 0.25) begin
      error($sformatf("committed context got %5.2f%% in its worst window", 100.0 * min_share[0]));
    end
    end_test("commit");
  endtask

  // Committed contexts among flooding ones whose decoders hold back the
  // read-out of egress words (kind 1 in bursts with short gaps, kind 2 at a
  // rate that walks). A flooding context holds 3 pages, the least a group of
  // Nt 8 64QAM needs, and a committed one the pages given. The suite gives
  // 11, or 32 when one context is committed, because it then takes most of
  // the slots that the flooding contexts leave and would run short of space. Under kind 1 the committed
  // contexts are held back too, about every 60,000 cycles, so that some
  // windows do not count. A window counts for a committed context when it was
  // eligible in every cycle of the window and of the frame before it.
  task automatic test_commit_withheld(int kind, int committed, int committed_pages,
                                      output real min_window, output int counted);
    string names[WHY_COUNT] = '{"", "no buffered group", "not running", "channel not ready",
                                "length", "egress space short", "a priori LLRs short"};
    begin_test($sformatf(
               "%0d of %0d flooding contexts committed to 25%%, egress space withheld %0s",
               committed,
               N,
               kind == 1 ? "in bursts" : "by a random walk"
               ));
    setup_defaults();
    cfg_withhold_kind = kind;
    for (int c = 0; c < N; c++) begin
      define_blocks(c, MAX_BLOCKS, 1, 0, 1'b0);
      if (c < committed) begin
        rate[c] = 8'd64;
        cfg_egr_cap[c] = committed_pages * 16;
        if (kind == 1) begin
          cfg_withhold_gap_min[c] = 30000;
          cfg_withhold_gap_max[c] = 90000;
        end
      end else begin
        cfg_egr_cap[c] = 3 * 16;
        cfg_withhold_gap_min[c] = 50;
        cfg_withhold_gap_max[c] = 400;
      end
    end
    global_reset();
    for (int c = 0; c < N; c++) begin
      enable(c);
    end
    run_cycles(14 * WINDOW_CYCLES);

    begin
      longint short_cycles;
      short_cycles = 0;
      for (int c = committed; c < N; c++) begin
        short_cycles += egress_short[c];
      end
      $display("   flooding contexts short of egress space in %5.2f%% of their cycles",
               100.0 * real'(short_cycles) / real'((N - committed) * int'(cycle)));
    end
    min_window = 1.0;
    counted = 0;
    for (int c = 0; c < committed; c++) begin
      int first;
      int slots[$];
      int bad[$];
      int seen_short[$];
      int why_frames[WHY_COUNT];
      int skipped;
      int own;
      int worst_start;
      real worst;
      string reasons;
      first = -1;
      for (int f = 0; f < frame_log.size() && first < 0; f++) begin
        if (frame_log[f] == c) begin
          first = f;
        end
      end
      slots.push_back(0);
      bad.push_back(0);
      seen_short.push_back(0);
      for (int w = 0; w < WHY_COUNT; w++) begin
        why_frames[w] = 0;
      end
      for (int f = 0; f < frame_why.size(); f++) begin
        int why;
        why = (frame_why[f] >> (8 * c)) & 255;
        slots.push_back(slots[f] + int'(frame_log[f] == c));
        bad.push_back(bad[f] + int'(why[WHY_SEEN_SHORT-1:0] != 0));
        seen_short.push_back(seen_short[f] + int'(why[WHY_SEEN_SHORT]));
        for (int w = 1; w < WHY_COUNT; w++) begin
          if (f >= first && why[w]) begin
            why_frames[w]++;
          end
        end
      end
      own = 0;
      skipped = 0;
      worst = 1.0;
      worst_start = -1;
      for (int s = first + 1; s + WINDOW_FRAMES <= frame_why.size(); s++) begin
        real share;
        if (bad[s+WINDOW_FRAMES] != bad[s-1]) begin
          skipped++;
          continue;
        end
        own++;
        share = real'(slots[s+WINDOW_FRAMES] - slots[s]) / real'(WINDOW_FRAMES);
        if (share < worst) begin
          worst = share;
          worst_start = s;
        end
      end
      reasons = "";
      for (int w = 1; w < WHY_COUNT; w++) begin
        if (why_frames[w] > 0) begin
          reasons = {reasons, $sformatf(", %0s in %0d", names[w], why_frames[w])};
        end
      end
      $display("   context %0d: %0d windows counted, worst %5.2f%% from frame %0d", c, own,
               100.0 * worst, worst_start);
      if (worst_start >= 0 && worst < 0.25) begin
        $display("   context %0d: %0d of %0d slots in the worst window, %0d frames of it short of egress space in the DUT's view only",
                 c, slots[worst_start+WINDOW_FRAMES] - slots[worst_start], WINDOW_FRAMES,
                 seen_short[worst_start+WINDOW_FRAMES] - seen_short[worst_start-1]);
      end
      if (skipped > 0) begin
        $display("   context %0d: %0d windows not counted, %0d of %0d frames not eligible%0s", c,
                 skipped, bad[frame_why.size()] - bad[first], frame_why.size() - first, reasons);
      end
      if (own > 0 && worst < 0.25) begin
        error($sformatf(
              "context %0d got %5.2f%% in a window in which it was eligible throughout",
              c,
              100.0 * worst
              ));
      end
      if (own < 4 * WINDOW_FRAMES) begin
        error($sformatf("context %0d was eligible throughout in only %0d windows", c, own));
      end
      if (worst < min_window) begin
        min_window = worst;
      end
      counted += own;
    end
    end_test("commit withheld");
  endtask

  // Every context committed, with the committed-rate sum at its bound.
  // Context 0 has 25% and the lowest weight.
  task automatic test_commit_all(output real worst_short);
    real expected  [N];
    real min_share [N];
    real max_share [N];
    real worst_pp;
    real worst_rel;
    int  windows;
    int  spare;
    begin_test("every context committed, the rate sum at its bound");
    setup_defaults();
    for (int c = 0; c < N; c++) begin
      define_blocks(c, MAX_BLOCKS, 1, 0, 1'b0);
      weight[c] = (c == 0) ? 5'd1 : 5'd16;
    end
    rate[0] = 8'd64;
    spare   = RATE_SUM_HALVES - (2 * 64 + 3);
    for (int c = 1; c < N; c++) begin
      rate[c] = 8'((spare / (N - c) - 3) / 2);
      spare   = spare - (2 * int'(rate[c]) + 3);
    end
    $display("   sum of 2 RATE + 3: %0d of %0d", RATE_SUM_HALVES - spare, RATE_SUM_HALVES);
    global_reset();
    for (int c = 0; c < N; c++) begin
      enable(c);
    end
    run_cycles(14 * WINDOW_CYCLES);
    for (int c = 0; c < N; c++) begin
      expected[c] = real'(rate[c]) / real'(RATE_FULL);
    end
    window_shares(2000, expected, N, worst_pp, worst_rel, min_share, max_share, windows);
    worst_short = 1.0;
    for (int c = 0; c < N; c++) begin
      if (min_share[c] - expected[c] < worst_short) begin
        worst_short = min_share[c] - expected[c];
      end
      $display("   context %0d rate %0d: worst window %5.2f%% (committed %5.2f%%)", c, rate[c],
               100.0 * min_share[c], 100.0 * expected[c]);
      if (min_share[c] < expected[c]) begin
        error($sformatf("context %0d got %5.2f%% in its worst window", c, 100.0 * min_share[c]));
      end
    end
    if (windows < 10 * WINDOW_FRAMES) begin
      error("committed run too short");
    end
    end_test("commit all");
  endtask

  // A committed context with the lowest weight lives on its commitment until
  // its deficit is deep in debt, then its RATE is cleared. Counting the
  // cycles in which it has an eligible group, it must start one after at
  // most the group in progress and one group of every other context. It is
  // committed again for the next round of the test.
  task automatic test_rate_removed(output int worst_wait);
    int bound;
    begin_test("committed context with its RATE cleared among flooding contexts");
    setup_defaults();
    for (int c = 0; c < N; c++) begin
      define_blocks(c, MAX_BLOCKS, 1, 0, 1'b0);
      weight[c] = (c == 0) ? 5'd1 : 5'(WEIGHT_MAX);
    end
    bound   = FRAME * GROUP_MAX * (N + 2);
    rate[0] = 8'd64;
    global_reset();
    for (int c = 0; c < N; c++) begin
      enable(c);
    end
    worst_wait = 0;
    for (int round = 0; round < 8; round++) begin
      int waited;
      int elapsed;
      run_cycles(2 * WINDOW_CYCLES + int'(rand_below(FRAME * GROUP_MAX)));
      rate[0] = 8'd0;
      waited  = 0;
      elapsed = 0;
      @(negedge clk);
      while (!(grp_take && grp_take_ctx == '0) && waited < 4 * bound) begin
        if (eligible_now(0)) begin
          waited++;
        end
        elapsed++;
        @(negedge clk);
      end
      $display("   round %0d: first group after %0d cycles, %0d of them eligible (bound %0d)",
               round, elapsed, waited, bound);
      if (waited > worst_wait) begin
        worst_wait = waited;
      end
      if (waited > bound) begin
        error($sformatf("context 0 waited %0d eligible cycles after its RATE was cleared", waited));
      end
      rate[0] = 8'd64;
    end
    end_test("rate removed");
  endtask

  // A context that can start a QR job now, from the DUT's inputs
  function automatic bit qr_startable(int c);
    bank_state_e state;
    state = bank_info[c][job[c].bank].state;
    return ctx_state[c] == CTX_RUNNING && job_valid[c]
        && (state == BANK_FREE || state == BANK_DRAINING);
  endfunction

  // The QR side of a RATE change. Context 0 at weight 1 lives on a 25%
  // commitment among 15 contexts of weight 16, all with one-vector blocks
  // and jobs of 900 to 1000 cycles, until its QR deficit is deep in debt.
  // Then its RATE is cleared, with no job of its own in the engine or with
  // one running. Once it can start a job, its next grant must come within
  // 16 cycles of the end of the job then running in the engine. It is
  // committed again for the next round.
  task automatic test_qr_rate_lift(bit in_flight, output int worst_wait, output int worst_late);
    localparam int LATE_MAX = 16;
    begin_test($sformatf(
               "QR grant after a RATE change, %0s",
               in_flight ? "with a job of its own running" : "with no job of its own in the engine"
               ));
    setup_defaults();
    check_missed = 1'b0;
    cfg_qr_min = 900;
    cfg_qr_max = 1000;
    cfg_fetch_min = 40;
    cfg_fetch_max = 80;
    cfg_fetch_at_start = 1'b1;
    cfg_drain_min = 10;
    cfg_drain_max = 30;
    for (int c = 0; c < N; c++) begin
      define_blocks(c, MAX_BLOCKS, 2, 1, 1'b0);
      for (int n = 0; n < MAX_BLOCKS; n++) begin
        blk_mode[c][n] = make_mode(NT_MAX, MOD_QPSK, K_4);
      end
      weight[c] = (c == 0) ? 5'd1 : 5'(WEIGHT_MAX);
    end
    rate[0] = 8'd64;
    global_reset();
    for (int c = 0; c < N; c++) begin
      enable(c);
    end
    worst_wait = 0;
    worst_late = 0;
    for (int round = 0; round < 4; round++) begin
      int waited;
      int elapsed;
      int taken;
      bit ready_seen;
      int running_ctx;
      int running_blk;
      longint free_at;
      int late;
      run_cycles(2 * WINDOW_CYCLES + int'(rand_below(4096)));
      while (in_flight ? !(qr_queue.size() > 0 && qr_queue[0].ctx == 0 && qr_queue[0].started >= 0)
             : (qr_holds(0) || !qr_startable(0))) begin
        @(negedge clk);
      end
      rate[0] = 8'd0;
      taken = grants[0];
      waited = 0;
      elapsed = 0;
      ready_seen = 1'b0;
      running_ctx = -1;
      running_blk = -1;
      free_at = -1;
      @(negedge clk);
      while (grants[0] == taken && elapsed < 300000) begin
        // The job running when context 0 can first start one, and the
        // cycle it leaves the engine
        if (qr_startable(0)) begin
          waited++;
          if (!ready_seen) begin
            ready_seen = 1'b1;
            if (qr_queue.size() > 0 && qr_queue[0].started >= 0) begin
              running_ctx = qr_queue[0].ctx;
              running_blk = qr_queue[0].blk;
            end else begin
              free_at = cycle;
            end
          end
        end
        if (ready_seen && free_at < 0 && (qr_queue.size() == 0 || qr_queue[0].ctx != running_ctx
            || qr_queue[0].blk != running_blk)) begin
          free_at = cycle;
        end
        elapsed++;
        @(negedge clk);
      end
      late = free_at < 0 ? elapsed : int'(cycle - free_at);
      $display(
          "   round %0d: next QR grant after %0d cycles, %0d of them with a job it could start, %0d after the engine's job ended",
          round, elapsed, waited, late);
      if (waited > worst_wait) begin
        worst_wait = waited;
      end
      if (late > worst_late) begin
        worst_late = late;
      end
      if (grants[0] == taken || late > LATE_MAX) begin
        error($sformatf(
              "context 0 granted %0d cycles after the engine's job ended (%0d after its RATE was cleared)",
              late,
              elapsed
              ));
      end
      rate[0] = 8'd64;
    end
    end_test("qr_rate_lift");
  endtask

  // Context 0 at weight 16 beside three contexts of weight 1, all with
  // 128-vector blocks, while its source sends at most a given number of
  // vectors past its last issue. Near 17, its next group closes just after
  // its last one ends, and no other context should take the share of its
  // weight in that gap.
  task automatic test_slot_gap(int ahead, output real heavy_share, output real light_share);
    int from;
    int count[4];
    begin_test($sformatf(
               "weight 16 against three of weight 1, at most %0d vectors sent ahead of its issue",
               ahead
               ));
    setup_defaults();
    for (int c = 0; c < 4; c++) begin
      define_blocks(c, MAX_BLOCKS, 2, 128, 1'b0);
      weight[c] = (c == 0) ? 5'd16 : 5'd1;
    end
    cfg_ahead[0] = ahead;
    global_reset();
    for (int c = 0; c < 4; c++) begin
      enable(c);
    end
    run_cycles(WINDOW_CYCLES / 2);
    from = frame_log.size();
    run_cycles(2 * WINDOW_CYCLES);
    for (int c = 0; c < 4; c++) begin
      count[c] = 0;
    end
    for (int f = from; f < frame_log.size(); f++) begin
      if (frame_log[f] >= 0 && frame_log[f] < 4) begin
        count[frame_log[f]]++;
      end
    end
    heavy_share = real'(count[0]) / real'(frame_log.size() - from);
    light_share = 0.0;
    for (int c = 1; c < 4; c++) begin
      if (real'(count[c]) / real'(frame_log.size() - from) > light_share) begin
        light_share = real'(count[c]) / real'(frame_log.size() - from);
      end
    end
    $display("   slots: context 0 %5.2f%%, contexts 1 to 3 %5.2f%%, %5.2f%% and %5.2f%%, %0d idle",
             100.0 * heavy_share, 100.0 * count[1] / (frame_log.size() - from),
             100.0 * count[2] / (frame_log.size() - from),
             100.0 * count[3] / (frame_log.size() - from),
             bubbles_between(from, frame_log.size()));
    // Work of its own is still on the way, so the heavier context must not
    // fall to the share of a lighter one
    if (heavy_share <= light_share) begin
      error($sformatf(
            "context 0 at weight 16 got %5.2f%% of the slots, a context of weight 1 %5.2f%%",
            100.0 * heavy_share,
            100.0 * light_share
            ));
    end
    end_test("slot_gap");
  endtask

  // A ceiling of 12.5% on a context that would otherwise win most slots
  task automatic test_ceiling();
    int count;
    int over;
    int first;
    begin_test("context 0 weight 16 with a 12.5% ceiling");
    setup_defaults();
    check_missed = 1'b0;
    for (int c = 0; c < 4; c++) begin
      define_blocks(c, MAX_BLOCKS, 1, 0, 1'b0);
    end
    weight[0] = 5'd16;
    ceil_share[0] = 8'd32;
    global_reset();
    for (int c = 0; c < 4; c++) begin
      enable(c);
    end
    run_cycles(6 * WINDOW_CYCLES);
    // Never more than the ceiling plus the two-group burst and one group
    count = 0;
    over  = 0;
    first = -1;
    for (int f = 0; f < frame_log.size(); f++) begin
      if (frame_log[f] == 0) begin
        count++;
        if (first < 0) begin
          first = f;
        end
      end
      if (first >= 0 && 8 * count > (f - first + 1) + 8 * 3 * GROUP_MAX) begin
        over++;
      end
    end
    $display("   share %5.2f%%, idle frames %0d of %0d", 100.0 * count / (frame_log.size() - first),
             bubbles_between(first, frame_log.size()), frame_log.size() - first);
    if (over > 0 || 100.0 * count / (frame_log.size() - first) < 11.5) begin
      error($sformatf("ceiling not kept (%0d frames over)", over));
    end
    end_test("ceiling");
  endtask

  // Egress space limits and group words over every mode
  task automatic test_egress();
    int want[N];
    begin_test("egress words over mixed modes with tight space");
    setup_defaults();
    cfg_egr_latency = 300;
    for (int c = 0; c < N; c++) begin
      define_blocks(c, 60, 2, 0, 1'b1);
      for (int n = 0; n < 60; n++) begin
        blk_ing_len[c][n]  = int'(rand_range(1, 60));
        blk_desc_len[c][n] = blk_ing_len[c][n];
      end
      cfg_egr_cap[c] = 48 + 16 * (c % 2);
    end
    cfg_qr_min = 30;
    cfg_qr_max = 80;
    cfg_drain_min = 40;
    cfg_drain_max = 80;
    global_reset();
    for (int c = 0; c < N; c++) begin
      enable(c);
    end
    for (int c = 0; c < N; c++) begin
      want[c] = 0;
      for (int n = 0; n < 60; n++) begin
        want[c] += blk_ing_len[c][n];
      end
    end
    for (int t = 0; t < 400; t++) begin
      bit done;
      done = 1'b1;
      for (int c = 0; c < N; c++) begin
        done = done && issues[c] == want[c];
      end
      if (done) begin
        break;
      end
      run_cycles(1000);
    end
    for (int c = 0; c < N; c++) begin
      if (issues[c] != want[c]) begin
        error($sformatf("context %0d issued %0d of %0d vectors", c, issues[c], want[c]));
      end
    end
    $display("   %0d cycles, %0d missed frames", cycle, missed);
    end_test("egress");
  endtask

  // Length mismatches: a stream block longer than its descriptor, then after
  // a context reset a block that ends short
  task automatic test_length();
    int lens_ing [5] = '{40, 50, 17, 16, 30};
    int lens_desc[5] = '{40, 40, 16, 17, 40};
    begin_test("block length checks");
    setup_defaults();
    check_missed = 1'b0;
    cfg_qr_min = 30;
    cfg_qr_max = 60;
    cfg_drain_min = 30;
    cfg_drain_max = 60;
    define_blocks(1, 30, 1, 0, 1'b1);
    define_blocks(0, 2, 2, 0, 1'b1);
    blk_ing_len[0][0]  = lens_ing[0];
    blk_desc_len[0][0] = lens_desc[0];
    blk_ing_len[0][1]  = lens_ing[1];
    blk_desc_len[0][1] = lens_desc[1];
    global_reset();
    enable(0);
    enable(1);
    run_cycles(3000);
    if (faults[0] != 1 || blk_issued[0][1] != 32 || st[0] != CTX_FAULTED) begin
      error($sformatf(
            "overrun: %0d faults, %0d vectors of block 1 issued", faults[0], blk_issued[0][1]));
    end

    // Reset, then a 17-vector stream block against 16 in the descriptor
    req_reset[0] = 1'b1;
    run_cycles(20);
    wait_disabled(0, 4000);
    if (st[0] != CTX_DISABLED) begin
      error("context 0 did not finish its reset");
    end
    blocks_defined[0] = 1;
    blk_ing_len[0][0] = lens_ing[2];
    blk_desc_len[0][0] = lens_desc[2];
    faults[0] = 0;
    enable(0);
    run_cycles(1500);
    if (faults[0] != 1 || blk_issued[0][0] != 16) begin
      error($sformatf("overrun by one: %0d faults, %0d vectors issued", faults[0], blk_issued[0][0]
            ));
    end

    // Blocks that end short of the descriptor
    for (int k = 3; k < 5; k++) begin
      req_reset[0] = 1'b1;
      run_cycles(20);
      wait_disabled(0, 4000);
      blocks_defined[0] = 1;
      blk_ing_len[0][0] = lens_ing[k];
      blk_desc_len[0][0] = lens_desc[k];
      faults[0] = 0;
      enable(0);
      run_cycles(1500);
      if (faults[0] != 1 || blk_issued[0][0] != ((lens_ing[k] - 1) / 16) * 16) begin
        error($sformatf(
              "short block %0d/%0d: %0d faults, %0d vectors issued",
              lens_ing[k],
              lens_desc[k],
              faults[0],
              blk_issued[0][0]
              ));
      end
    end
    if (faults[1] != 0) begin
      error("context 1 faulted");
    end
    end_test("length");
  endtask

  // Context reset in mid-traffic and a drain: the other contexts go on, and
  // the reset context starts over from block 0
  task automatic test_reset_drain();
    int count_before;
    begin_test("context reset and drain while others run");
    setup_defaults();
    check_missed = 1'b0;
    for (int c = 0; c < N; c++) begin
      define_blocks(c, MAX_BLOCKS, 1, 0, 1'b1);
    end
    cfg_qr_min = 60;
    cfg_qr_max = 200;
    global_reset();
    for (int c = 0; c < N; c++) begin
      enable(c);
    end
    run_cycles(6000);
    for (int r = 0; r < 6; r++) begin
      int c;
      c = r % N;
      count_before = issues[(c+1)%N];
      req_reset[c] = 1'b1;
      run_cycles(int'(rand_range(100, 400)));
      wait_disabled(c, 4000);
      if (st[c] != CTX_DISABLED) begin
        error($sformatf("context %0d still %s after its reset", c, st[c].name()));
      end
      enable(c);
      run_cycles(int'(rand_range(2000, 4000)));
      if (issues[(c+1)%N] == count_before) begin
        error($sformatf("context %0d stalled during a reset of context %0d", (c + 1) % N, c));
      end
    end
    req_drain[1%N] = 1'b1;
    count_before   = grants[1%N];
    run_cycles(4000);
    if (grants[1%N] != count_before) begin
      error("grant to a draining context");
    end
    end_test("reset_drain");
  endtask

  // QR engine as the bottleneck: short blocks and long QR jobs, so the
  // engine time follows the weights 8:4:2:2
  task automatic test_qr_share(output real worst_pp);
    longint total;
    begin_test("QR engine shares 8:4:2:2 with 16-vector blocks");
    setup_defaults();
    cfg_qr_min = 300;
    cfg_qr_max = 384;
    cfg_fetch_min = 20;
    cfg_fetch_max = 60;
    cfg_drain_min = 100;
    cfg_drain_max = 200;
    for (int c = 0; c < 4; c++) begin
      define_blocks(c, MAX_BLOCKS, 2, 16, 1'b0);
    end
    weight[0] = 5'd8;
    weight[1] = 5'd4;
    weight[2] = 5'd2;
    weight[3] = 5'd2;
    global_reset();
    for (int c = 0; c < 4; c++) begin
      enable(c);
    end
    run_cycles(8 * WINDOW_CYCLES);
    total = 0;
    for (int c = 0; c < 4; c++) begin
      total += qr_cycles[c];
    end
    worst_pp = 0.0;
    for (int c = 0; c < 4; c++) begin
      real share;
      real dev;
      share = real'(qr_cycles[c]) / real'(total);
      dev   = share - real'(weight[c]) / 16.0;
      dev   = dev < 0.0 ? -dev : dev;
      if (100.0 * dev > worst_pp) begin
        worst_pp = 100.0 * dev;
      end
      $display("   context %0d weight %0d: %5.2f%% of %0d QR cycles", c, weight[c], 100.0 * share,
               total);
    end
    if (worst_pp > 3.0) begin
      error($sformatf("QR share off by %4.2f percentage points", worst_pp));
    end
    end_test("qr_share");
  endtask

  // Context 0 of weight 16 against contexts of weight 1, every block one
  // vector long and so one QR job of an Nr 16, Nt 8 block. The next channel
  // block of a context is fetched only once the engine has started its last
  // job, so its offer drops for about one job after each grant and it can
  // take at most every other job. It is owed more than that, so it should
  // get about half of the jobs, or its ceiling where that is lower.
  task automatic test_qr_weight(int contexts, int ceiling, output real job_share);
    int  from;
    int  busy;
    int  own;
    int  jobs;
    int  jobs_before[N];
    int  light_min;
    int  light_max;
    real time_share;
    real limit;
    begin_test($sformatf(
               "QR engine, context 0 of weight 16 against %0d of weight 1, ceiling %0d/256",
               contexts - 1,
               ceiling
               ));
    setup_defaults();
    cfg_qr_min = 300;
    cfg_qr_max = 384;
    cfg_fetch_min = 40;
    cfg_fetch_max = 80;
    cfg_fetch_at_start = 1'b1;
    cfg_drain_min = 10;
    cfg_drain_max = 30;
    for (int c = 0; c < contexts; c++) begin
      define_blocks(c, MAX_BLOCKS, 2, 1, 1'b0);
      for (int n = 0; n < MAX_BLOCKS; n++) begin
        blk_mode[c][n] = make_mode(NT_MAX, MOD_QPSK, K_4);
      end
    end
    weight[0] = 5'd16;
    ceil_share[0] = 8'(ceiling);
    global_reset();
    for (int c = 0; c < contexts; c++) begin
      enable(c);
    end

    // Counted after one window, by which the ceiling bucket has spent its
    // starting burst
    run_cycles(WINDOW_CYCLES);
    from = qr_log.size();
    for (int c = 0; c < N; c++) begin
      jobs_before[c] = grants[c];
    end
    run_cycles(6 * WINDOW_CYCLES);

    busy = 0;
    own  = 0;
    for (int t = from; t < qr_log.size(); t++) begin
      busy += int'(qr_log[t] >= 0);
      own += int'(qr_log[t] == 0);
    end
    jobs = 0;
    light_min = 1 << 30;
    light_max = 0;
    for (int c = 0; c < contexts; c++) begin
      int taken;
      taken = grants[c] - jobs_before[c];
      jobs += taken;
      if (c > 0) begin
        light_min = taken < light_min ? taken : light_min;
        light_max = taken > light_max ? taken : light_max;
      end
    end
    job_share  = real'(grants[0] - jobs_before[0]) / real'(jobs);
    time_share = real'(own) / real'(qr_log.size() - from);
    $display(
        "   context 0 %0d of %0d jobs (%5.2f%%), %5.2f%% of the engine time, engine busy %5.2f%%",
        grants[0] - jobs_before[0], jobs, 100.0 * job_share, 100.0 * time_share,
        100.0 * busy / (qr_log.size() - from));
    $display("   contexts 1 to %0d took %0d to %0d jobs each", contexts - 1, light_min, light_max);

    if (busy < (qr_log.size() - from) * 9 / 10) begin
      error("QR engine not kept busy");
    end
    if (light_min == 0 || light_max > 2 * light_min + 2) begin
      error($sformatf("contexts of equal weight took %0d to %0d jobs", light_min, light_max));
    end
    if (ceiling == 0) begin
      if (job_share < 0.4) begin
        error($sformatf("context 0 took %5.2f%% of the jobs", 100.0 * job_share));
      end
    end else begin
      // The ceiling allows a burst of 2,048 cycles and a job in progress at
      // either end of the count
      limit = (real'(ceiling) * real'(qr_log.size() - from) / 256.0
          + 2048.0 + 2.0 * real'(cfg_qr_max)) / real'(qr_log.size() - from);
      if (time_share < real'(ceiling) / 256.0 - 0.02 || time_share > limit) begin
        error($sformatf(
              "context 0 took %5.2f%% of the engine time against a ceiling of %5.2f%%",
              100.0 * time_share,
              100.0 * real'(ceiling) / 256.0
              ));
      end
    end
    end_test("qr_weight");
  endtask

  // QR ceiling row with jobs near the longest a charge can report: context 0
  // alone at weight 1, or at weight 16 beside three contexts of weight 1,
  // one-vector blocks and the next job fetched soon after the last one has
  // started. Over every span of the run, context 0 must stay within C/256 of
  // the engine cycles plus the full bucket of 2,048 cycles and one job.
  task automatic test_qr_ceiling_row(int contexts, int ceiling, output real worst_excess);
    longint own;
    longint low;
    longint excess;
    longint allowed;
    int length;
    real time_share;
    begin_test($sformatf(
               "QR ceiling %0d/256 on context 0 with %0d other contexts and jobs of 900 to 1000 cycles",
               ceiling,
               contexts - 1
               ));
    setup_defaults();
    cfg_qr_min = 900;
    cfg_qr_max = 1000;
    cfg_fetch_min = 40;
    cfg_fetch_max = 80;
    cfg_fetch_at_start = 1'b1;
    cfg_drain_min = 10;
    cfg_drain_max = 30;
    for (int c = 0; c < contexts; c++) begin
      define_blocks(c, MAX_BLOCKS, 2, 1, 1'b0);
      for (int n = 0; n < MAX_BLOCKS; n++) begin
        blk_mode[c][n] = make_mode(NT_MAX, MOD_QPSK, K_4);
      end
    end
    weight[0] = contexts > 1 ? 5'd16 : 5'd1;
    ceil_share[0] = 8'(ceiling);
    global_reset();
    for (int c = 0; c < contexts; c++) begin
      enable(c);
    end
    run_cycles(12 * WINDOW_CYCLES);

    // Largest excess over C/256 of any span, in 1/256 cycle
    own = 0;
    low = 0;
    excess = 0;
    for (int t = 0; t < qr_log.size(); t++) begin
      own += longint'(qr_log[t] == 0);
      if (256 * own - longint'(ceiling) * longint'(t + 1) - low > excess) begin
        excess = 256 * own - longint'(ceiling) * longint'(t + 1) - low;
      end
      if (256 * own - longint'(ceiling) * longint'(t + 1) < low) begin
        low = 256 * own - longint'(ceiling) * longint'(t + 1);
      end
    end
    length = qr_job_max[0];
    allowed = 256 * (2048 + longint'(length));
    worst_excess = real'(excess) / 256.0;
    time_share = real'(own) / real'(qr_log.size());
    $display("   context 0 %0d of %0d engine cycles (%5.2f%%), row allows %0d over the run",
             own, qr_log.size(), 100.0 * time_share,
             (longint'(ceiling) * longint'(qr_log.size()) + allowed) / 256);
    $display("   worst span %0.1f cycles above C/256, allowed 2,048 and a job of %0d", worst_excess,
             length);
    if (excess > allowed) begin
      error($sformatf(
            "context 0 exceeded its QR ceiling by %0.1f cycles in a span", worst_excess));
    end
    if (time_share < real'(ceiling) / 256.0 - 0.02) begin
      error($sformatf(
            "context 0 took %5.2f%% of the engine under a ceiling of %5.2f%%",
            100.0 * time_share,
            100.0 * real'(ceiling) / 256.0
            ));
    end
    end_test("qr_ceiling_row");
  endtask

  // Context 0 committed to 25% with 16-vector blocks, whose QR jobs could
  // take far more than a quarter of the engine, against three contexts of
  // weight 16 with one-vector blocks (a QR job per vector)
  task automatic test_qr_commit(output real min_window, output real long_share);
    int  first;
    int  busy;
    int  own;
    int  prefix[$];
    real share;
    begin_test("context 0 committed to 25% of QR time against one-vector blocks");
    setup_defaults();
    cfg_fetch_min = 1;
    cfg_fetch_max = 8;
    cfg_drain_min = 10;
    cfg_drain_max = 30;
    define_blocks(0, MAX_BLOCKS, 2, 16, 1'b0);
    rate[0] = 8'd64;
    for (int c = 1; c < 4; c++) begin
      define_blocks(c, MAX_BLOCKS, 2, 1, 1'b0);
      weight[c] = 5'd16;
    end
    global_reset();
    for (int c = 0; c < 4; c++) begin
      enable(c);
    end
    run_cycles(14 * WINDOW_CYCLES);

    // Engine time from context 0's first job on
    first = -1;
    for (int t = 0; t < qr_log.size() && first < 0; t++) begin
      if (qr_log[t] == 0) begin
        first = t;
      end
    end
    busy = 0;
    own  = 0;
    prefix.push_back(0);
    for (int t = first; t < qr_log.size(); t++) begin
      busy += int'(qr_log[t] >= 0);
      own += int'(qr_log[t] == 0);
      prefix.push_back(own);
    end
    long_share = real'(own) / real'(qr_log.size() - first);
    min_window = 1.0;
    for (int t = 0; t + WINDOW_CYCLES < prefix.size(); t++) begin
      share = real'(prefix[t+WINDOW_CYCLES] - prefix[t]) / real'(WINDOW_CYCLES);
      if (share < min_window) begin
        min_window = share;
      end
    end
    $display("   engine busy %5.2f%%, context 0 %5.2f%% overall and %5.2f%% in the worst window",
             100.0 * busy / (qr_log.size() - first), 100.0 * long_share, 100.0 * min_window);
    $display("   context 0 %0d jobs, contexts 1 to 3 %0d, %0d and %0d jobs", grants[0], grants[1],
             grants[2], grants[3]);
    if (busy < (qr_log.size() - first) * 9 / 10) begin
      error("QR engine not kept busy");
    end
    // A window may miss the job that context 0 waited for and the one queued
    // ahead of it
    if (long_share < 0.25 || real'(WINDOW_CYCLES) * min_window
        < 0.25 * real'(WINDOW_CYCLES) - 2.0 * real'(cfg_qr_max)) begin
      error($sformatf(
            "committed context got %5.2f%% of QR time, %5.2f%% in its worst window",
            100.0 * long_share,
            100.0 * min_window
            ));
    end
    end_test("qr_commit");
  endtask

  // Flagged and unflagged blocks of every mode mixed in every context, with
  // decoders of different speeds and space
  task automatic test_apri_mixed();
    int want[N];
    int flagged;
    begin_test("flagged and unflagged blocks with decoders of different speeds");
    setup_defaults();
    cfg_egr_latency = 300;
    cfg_qr_min = 30;
    cfg_qr_max = 80;
    cfg_drain_min = 40;
    cfg_drain_max = 80;
    flagged = 0;
    for (int c = 0; c < N; c++) begin
      define_blocks(c, 40, 2, 0, 1'b1);
      for (int n = 0; n < 40; n++) begin
        blk_ing_len[c][n]  = int'(rand_range(1, 60));
        blk_desc_len[c][n] = blk_ing_len[c][n];
      end
      flag_blocks(c, 60);
      flagged += apr_blocks[c];
      src_rate[c]  = (c % 4 == 0) ? 100 : (c % 4 == 1) ? 30 : (c % 4 == 2) ? 8 : 60;
      src_space[c] = 48 + 48 * (c % 3);
    end
    global_reset();
    for (int c = 0; c < N; c++) begin
      enable(c);
      want[c] = 0;
      for (int n = 0; n < 40; n++) begin
        want[c] += blk_ing_len[c][n];
      end
    end
    for (int t = 0; t < 400; t++) begin
      bit done;
      done = 1'b1;
      for (int c = 0; c < N; c++) begin
        done = done && issues[c] == want[c];
      end
      if (done) begin
        break;
      end
      run_cycles(1000);
    end
    for (int c = 0; c < N; c++) begin
      if (issues[c] != want[c] || pops[c] != apr_blocks[c] || apr_faults[c] != 0) begin
        error($sformatf(
              "context %0d issued %0d of %0d vectors, %0d of %0d block ends, %0d faults",
              c,
              issues[c],
              want[c],
              pops[c],
              apr_blocks[c],
              apr_faults[c]
              ));
      end
    end
    $display("   %0d flagged blocks, %0d cycles, %0d missed frames", flagged, cycle, missed);
    end_test("apri_mixed");
  endtask

  // Context 0 at Nt 8, 64QAM with 48 beats a group gets 100 beats and then
  // nothing, while the other contexts flood. It may issue two groups and
  // must not hold up the others. Then its decoder sends the rest.
  task automatic test_apri_withheld();
    int first;
    int idle;
    begin_test("one decoder withholds its a priori LLRs while the other contexts flood");
    setup_defaults();
    for (int c = 1; c < N; c++) begin
      define_blocks(c, MAX_BLOCKS, 1, 0, 1'b0);
    end
    define_blocks(0, 4, 2, 64, 1'b0);
    flag_blocks(0, 100);
    src_limit[0] = 100;
    global_reset();
    for (int c = 0; c < N; c++) begin
      enable(c);
    end
    run_cycles(5 * WINDOW_CYCLES);
    first = -1;
    for (int f = 0; f < frame_log.size() && first < 0; f++) begin
      if (frame_log[f] >= 0) begin
        first = f;
      end
    end
    idle = bubbles_between(first + 2000, frame_log.size());
    $display("   context 0 issued %0d vectors on 100 beats, others %0d idle frames of %0d",
             issues[0], idle, frame_log.size() - first - 2000);
    if (issues[0] != 2 * GROUP_MAX || idle != 0 || missed != 0) begin
      error($sformatf(
            "context 0 issued %0d vectors, %0d idle frames, %0d missed", issues[0], idle, missed));
    end
    src_limit[0] = 1 << 30;
    run_cycles(2 * WINDOW_CYCLES);
    if (issues[0] != 4 * 64 || pops[0] != 4) begin
      error($sformatf("context 0 issued %0d of 256 vectors once its decoder went on", issues[0]));
    end
    end_test("apri_withheld");
  endtask

  // A priori blocks of the wrong length for a 40-vector block at Nt 2, QPSK
  // (160 LLRs, 10 beats, 4 beats a full group). Context 1 runs flagged
  // blocks beside it and must not fault.
  task automatic test_apri_length();
    int lens  [6] = '{150, 176, 176, 100, 176, 160};
    bit ends  [6] = '{1, 1, 0, 1, 0, 1};
    int held  [6] = '{0, 0, 0, 6, 10, 0};
    int issued[6] = '{0, 0, 0, 16, 32, 40};
    begin_test("a priori length checks");
    setup_defaults();
    check_missed = 1'b0;
    cfg_qr_min = 30;
    cfg_qr_max = 60;
    cfg_drain_min = 30;
    cfg_drain_max = 60;
    define_blocks(1, 30, 1, 0, 1'b1);
    flag_blocks(1, 50);
    global_reset();
    enable(1);
    for (int k = 0; k < 6; k++) begin
      if (k > 0) begin
        req_reset[0] = 1'b1;
        run_cycles(20);
        wait_disabled(0, 4000);
      end
      define_blocks(0, 1, 2, 40, 1'b0);
      blk_mode[0][0] = make_mode(2, MOD_QPSK, K_4);
      blk_mode[0][0].apri = 1'b1;
      apr_blocks[0] = 1;
      apr_len[0][0] = lens[k];
      apr_tlast[0][0] = ends[k];
      src_limit[0] = held[k] > 0 ? held[k] : 1 << 30;
      apr_faults[0] = 0;
      pops[0] = 0;
      enable(0);
      run_cycles(1500);
      src_limit[0] = 1 << 30;
      run_cycles(500);
      if (apr_faults[0] != int'(k < 5) || blk_issued[0][0] != issued[k] || pops[0] != int'(k == 5)
          || faults[0] != 0) begin
        error($sformatf(
              "a priori block of %0d LLRs%0s held at %0d beats: %0d faults, %0d vectors, %0d pops",
              lens[k],
              ends[k] ? "" : " without an end",
              held[k],
              apr_faults[0],
              blk_issued[0][0],
              pops[0]
              ));
      end
    end
    if (faults[1] != 0 || apr_faults[1] != 0) begin
      error("context 1 faulted");
    end
    $display("   context 1: %0d vectors, %0d flagged blocks ended", issues[1], pops[1]);
    end_test("apri_length");
  endtask

  // Blocks of 33 and 17 vectors of one context end in a one-vector group,
  // after which the next block's first group is picked speculatively. The
  // decoder is slower than the pipeline, so that group often still lacks its
  // a priori LLRs.
  task automatic test_apri_single();
    int vectors;
    begin_test("speculative picks of flagged groups with a slow decoder");
    setup_defaults();
    cfg_qr_min = 10;
    cfg_qr_max = 24;
    cfg_fetch_min = 1;
    cfg_fetch_max = 4;
    cfg_drain_min = 10;
    cfg_drain_max = 20;
    define_blocks(0, 120, 2, 1, 1'b1);
    vectors = 0;
    for (int n = 0; n < 120; n++) begin
      blk_ing_len[0][n]  = (n % 2 == 0) ? 33 : 17;
      blk_desc_len[0][n] = blk_ing_len[0][n];
      vectors += blk_ing_len[0][n];
    end
    flag_blocks(0, 80);
    src_rate[0]  = 30;
    src_space[0] = 64;
    global_reset();
    enable(0);
    run_cycles(vectors * 16 + 4000);
    if (issues[0] != vectors || missed != 0 || pops[0] != apr_blocks[0] || apr_faults[0] != 0) begin
      error($sformatf(
            "%0d of %0d vectors, %0d missed frames, %0d of %0d block ends",
            issues[0],
            vectors,
            missed,
            pops[0],
            apr_blocks[0]
            ));
    end
    $display("   %0d vectors of %0d blocks in %0d cycles, %0d missed frames", issues[0], 120,
             cycle, missed);
    end_test("apri_single");
  endtask

  // Context resets in mid-traffic with a priori LLRs stored and flagged groups
  // in progress. The context starts over with the decoder's next blocks.
  task automatic test_apri_reset();
    int count_before;
    begin_test("context resets with flagged blocks in flight");
    setup_defaults();
    check_missed = 1'b0;
    for (int c = 0; c < N; c++) begin
      define_blocks(c, MAX_BLOCKS, 1, 0, 1'b1);
      flag_blocks(c, 70);
      src_rate[c] = 50 + 10 * (c % 5);
    end
    cfg_qr_min = 60;
    cfg_qr_max = 200;
    global_reset();
    for (int c = 0; c < N; c++) begin
      enable(c);
    end
    run_cycles(6000);
    for (int r = 0; r < 6; r++) begin
      int c;
      c = (3 * r) % N;
      count_before = issues[c];
      req_reset[c] = 1'b1;
      run_cycles(int'(rand_range(100, 400)));
      wait_disabled(c, 4000);
      if (st[c] != CTX_DISABLED) begin
        error($sformatf("context %0d still %s after its reset", c, st[c].name()));
      end
      enable(c);
      run_cycles(int'(rand_range(3000, 5000)));
      if (issues[c] == count_before) begin
        error($sformatf("context %0d issued nothing after its reset", c));
      end
    end
    for (int c = 0; c < N; c++) begin
      if (faults[c] != 0 || apr_faults[c] != 0) begin
        error($sformatf("context %0d faulted", c));
      end
    end
    end_test("apri_reset");
  endtask

  real qr_pp;
  real fair_pp[2];
  real fair_rel[2];
  real commit_min[2];
  real commit_share[2];
  real qr_commit_min;
  real qr_commit_share;
  localparam int QR_WEIGHT_CASES = 5;
  int qr_weight_ctx[QR_WEIGHT_CASES] = '{4, N, N, N, N};
  int qr_weight_ceil[QR_WEIGHT_CASES] = '{0, 0, 24, 76, 87};
  real qr_weight_share[QR_WEIGHT_CASES];
  localparam int QR_ROW_CASES = 3;
  int qr_row_ctx[QR_ROW_CASES] = '{1, 1, 4};
  int qr_row_ceil[QR_ROW_CASES] = '{24, 76, 24};
  real qr_row_excess[QR_ROW_CASES];
  real commit_all_short;
  int rate_removed_wait;
  int qr_lift_wait[2];
  localparam int SLOT_GAP_CASES = 4;
  int slot_gap_ahead[SLOT_GAP_CASES] = '{0, 20, 18, 17};
  real slot_gap_heavy[SLOT_GAP_CASES];
  real slot_gap_light[SLOT_GAP_CASES];
  int qr_lift_late[2];
  real withheld_min[2][2];
  int withheld_count[2][2];
  string only;

  initial begin
    if (!$value$plusargs("seed=%d", rng_state)) begin
      rng_state = 64'd1;
    end
    rng_state = rng_state ^ 64'h9e3779b97f4a7c15;
    errors = 0;
    rst_n = 1'b0;
    cycle = 0;
    setup_defaults();
    // One test alone, for a quicker run while debugging
    if ($value$plusargs("only=%s", only)) begin
      if (only == "commit_all") begin
        test_commit_all(commit_all_short);
      end else if (only == "rate_removed") begin
        test_rate_removed(rate_removed_wait);
      end else if (only == "qr_rate_lift") begin
        test_qr_rate_lift(1'b0, qr_lift_wait[0], qr_lift_late[0]);
        test_qr_rate_lift(1'b1, qr_lift_wait[1], qr_lift_late[1]);
      end else if (only == "qr_weight") begin
        for (int k = 0; k < QR_WEIGHT_CASES; k++) begin
          test_qr_weight(qr_weight_ctx[k], qr_weight_ceil[k], qr_weight_share[k]);
        end
      end else if (only == "qr_ceiling") begin
        for (int k = 0; k < QR_ROW_CASES; k++) begin
          test_qr_ceiling_row(qr_row_ctx[k], qr_row_ceil[k], qr_row_excess[k]);
        end
      end else if (only == "slot_gap") begin
        for (int k = 0; k < SLOT_GAP_CASES; k++) begin
          test_slot_gap(slot_gap_ahead[k], slot_gap_heavy[k], slot_gap_light[k]);
        end
      end else if (only == "egress") begin
        test_egress();
      end else if (only == "apri") begin
        test_bubble_same_context(1'b1, 1'b1);
        test_apri_mixed();
        test_apri_withheld();
        test_apri_single();
        test_apri_length();
        test_apri_reset();
      end else if (only == "commit_shortfall") begin
        // Bursts with 11 pages for the single committed context too. At
        // seed 4 the second run leaves context 1 one slot short of 25% in a
        // window in which it was eligible throughout.
        test_commit_withheld(1, 1, 11, withheld_min[0][0], withheld_count[0][0]);
        test_commit_withheld(1, 3, 11, withheld_min[0][1], withheld_count[0][1]);
      end else if (only == "commit_withheld") begin
        for (int kind = 1; kind <= 2; kind++) begin
          test_commit_withheld(kind, 1, 32, withheld_min[kind-1][0], withheld_count[kind-1][0]);
          test_commit_withheld(kind, 3, 11, withheld_min[kind-1][1], withheld_count[kind-1][1]);
        end
      end else begin
        error($sformatf("no test %s", only));
      end
      if (errors != 0) begin
        $fatal(1, "FAIL: %0d errors", errors);
      end
      $display("PASS");
      $finish;
    end
    test_bubble_contexts();
    test_bubble_same_context(1'b0, 1'b0);
    test_bubble_same_context(1'b1, 1'b0);
    test_egress();
    test_length();
    test_reset_drain();
    test_fairness(0, fair_pp[0], fair_rel[0]);
    test_fairness(1, fair_pp[1], fair_rel[1]);
    test_commit(1, commit_min[0], commit_share[0]);
    test_commit(3, commit_min[1], commit_share[1]);
    test_commit_all(commit_all_short);
    test_rate_removed(rate_removed_wait);
    test_qr_rate_lift(1'b0, qr_lift_wait[0], qr_lift_late[0]);
    test_qr_rate_lift(1'b1, qr_lift_wait[1], qr_lift_late[1]);
    test_ceiling();
    for (int k = 0; k < SLOT_GAP_CASES; k++) begin
      test_slot_gap(slot_gap_ahead[k], slot_gap_heavy[k], slot_gap_light[k]);
    end
    test_qr_share(qr_pp);
    test_qr_commit(qr_commit_min, qr_commit_share);
    for (int k = 0; k < QR_WEIGHT_CASES; k++) begin
      test_qr_weight(qr_weight_ctx[k], qr_weight_ceil[k], qr_weight_share[k]);
    end
    for (int k = 0; k < QR_ROW_CASES; k++) begin
      test_qr_ceiling_row(qr_row_ctx[k], qr_row_ceil[k], qr_row_excess[k]);
    end
    for (int kind = 1; kind <= 2; kind++) begin
      test_commit_withheld(kind, 1, 32, withheld_min[kind-1][0], withheld_count[kind-1][0]);
      test_commit_withheld(kind, 3, 11, withheld_min[kind-1][1], withheld_count[kind-1][1]);
    end
    test_bubble_same_context(1'b1, 1'b1);
    test_apri_mixed();
    test_apri_withheld();
    test_apri_single();
    test_apri_length();
    test_apri_reset();
    $display(
        "fairness worst deviation: %4.2f / %4.2f percentage points, %4.1f%% / %4.1f%% of the share",
        fair_pp[0], fair_pp[1], 100.0 * fair_rel[0], 100.0 * fair_rel[1]);
    $display("committed share alone: %5.2f%% overall, %5.2f%% in the worst window",
             100.0 * commit_share[0], 100.0 * commit_min[0]);
    $display(
        "committed share with two others committed: %5.2f%% overall, %5.2f%% in the worst window",
        100.0 * commit_share[1], 100.0 * commit_min[1]);
    for (int kind = 1; kind <= 2; kind++) begin
      $display(
          "committed share, egress space withheld %0s: %5.2f%% (one committed) and %5.2f%% (three) in the worst window counted",
          kind == 1 ? "in bursts" : "by a random walk", 100.0 * withheld_min[kind-1][0],
          100.0 * withheld_min[kind-1][1]);
    end
    $display(
        "every context committed, rate sum at its bound: worst window %5.2f points %s the committed share",
        100.0 * (commit_all_short < 0.0 ? -commit_all_short : commit_all_short),
        commit_all_short < 0.0 ? "below" : "above");
    $display("first group after a RATE change: %0d cycles at worst", rate_removed_wait);
    $display(
        "first QR grant after a RATE change: %0d and %0d cycles at worst with no job of its own in the engine and with one running, %0d and %0d after the engine's job ended",
        qr_lift_wait[0], qr_lift_wait[1], qr_lift_late[0], qr_lift_late[1]);
    $display("QR engine worst deviation over the run: %4.2f percentage points", qr_pp);
    $display(
        "committed QR time against one-vector blocks: %5.2f%% overall, %5.2f%% in the worst window",
        100.0 * qr_commit_share, 100.0 * qr_commit_min);
    for (int k = 0; k < QR_WEIGHT_CASES; k++) begin
      $display("weight 16 against %0d contexts of weight 1, QR ceiling %0d: %5.2f%% of the jobs",
               qr_weight_ctx[k] - 1, qr_weight_ceil[k], 100.0 * qr_weight_share[k]);
    end
    for (int k = 0; k < SLOT_GAP_CASES; k++) begin
      $display(
          "weight 16 against three of weight 1, %0d vectors ahead (0 for any): %5.2f%% of the slots, at most %5.2f%% for weight 1",
          slot_gap_ahead[k], 100.0 * slot_gap_heavy[k], 100.0 * slot_gap_light[k]);
    end
    for (int k = 0; k < QR_ROW_CASES; k++) begin
      $display(
          "QR ceiling %0d with %0d other contexts: worst span %0.1f cycles above the ceiling share",
          qr_row_ceil[k], qr_row_ctx[k] - 1, qr_row_excess[k]);
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
