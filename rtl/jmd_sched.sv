// Group scheduler and QR arbiter.
//
// A free-running phase counter divides time into four-cycle frames, and one
// vector issues at phase 0 of a frame. The next group is chosen while the
// current one runs: eligibility is sampled at phase 1, the slot account picks
// at phase 2 and the group is decided at phase 3 after a last check against
// the live ingress head and context state, so that the take and the read
// leave from registers at phase 0. The context that started a group in the
// previous frame has no trustworthy ingress head at phase 1, so it is picked
// speculatively and a second pick without it stands by for the case where it
// turns out to have no group. QR jobs are picked every cycle from the QR
// account, granted at most once every four cycles and sent out a cycle later.
module jmd_sched
  import jmd_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // ingress
    input  logic       [    NUM_CTX-1:0] i_grp_valid,
    input  grp_desc_t                    i_grp_desc       [NUM_CTX],
    output logic                         o_grp_take,
    output logic       [      CTX_W-1:0] o_grp_take_ctx,
    output logic                         o_rd_valid,
    output vec_tag_t                     o_rd_tag,
    // channel state
    input  bank_info_t                   i_bank_info      [NUM_CTX][CHST_BANKS],
    output logic                         o_bank_load,
    output logic       [      CTX_W-1:0] o_bank_load_ctx,
    output logic                         o_bank_load_bank,
    output logic       [      SEQ_W-1:0] o_bank_load_seq,
    output logic       [  BLK_LEN_W-1:0] o_bank_load_len,
    output mode_t                        o_bank_load_mode,
    output logic                         o_bank_drain,
    output logic       [      CTX_W-1:0] o_bank_drain_ctx,
    output logic                         o_bank_drain_bank,
    // job queue and QR engine
    input  logic       [    NUM_CTX-1:0] i_job_valid,
    input  qr_job_t                      i_job            [NUM_CTX],
    input  logic       [  BLK_LEN_W-1:0] i_job_len        [NUM_CTX],
    input  logic                         i_qr_ready,
    output logic                         o_qr_grant,
    output logic       [      CTX_W-1:0] o_qr_grant_ctx,
    input  logic                         i_qr_done,
    input  logic       [      CTX_W-1:0] i_qr_done_ctx,
    input  logic       [QR_CYCLES_W-1:0] i_qr_done_cycles,
    // egress space
    input  logic       [EGR_AVAIL_W-1:0] i_egr_words_avail[NUM_CTX],
    output logic                         o_egr_rsv,
    output logic       [      CTX_W-1:0] o_egr_rsv_ctx,
    output logic       [  EGR_GRP_W-1:0] o_egr_rsv_words,
    // contexts and shares
    input  ctx_state_e                   i_ctx_state      [NUM_CTX],
    input  logic       [    EPOCH_W-1:0] i_ctx_epoch      [NUM_CTX],
    input  logic       [    NUM_CTX-1:0] i_ctx_flush,
    input  logic       [   WEIGHT_W-1:0] i_weight         [NUM_CTX],
    input  logic       [     RATE_W-1:0] i_rate           [NUM_CTX],
    input  logic       [     RATE_W-1:0] i_ceil           [NUM_CTX],
    output logic                         o_len_fault,
    output logic       [      CTX_W-1:0] o_len_fault_ctx,
    output logic       [    NUM_CTX-1:0] o_ctx_busy,
    // a priori LLRs
    input  logic       [  APR_CNT_W-1:0] i_apr_stored     [NUM_CTX],
    input  logic       [    NUM_CTX-1:0] i_apr_end_valid,
    input  logic       [ APR_LLRS_W-1:0] i_apr_end_llrs   [NUM_CTX],
    output logic                         o_apr_pop,
    output logic       [      CTX_W-1:0] o_apr_pop_ctx,
    output logic                         o_apr_fault,
    output logic       [      CTX_W-1:0] o_apr_fault_ctx
);

  localparam int PHASE_W = $clog2(FRAME);
  localparam logic [PHASE_W-1:0] PHASE_ISSUE = PHASE_W'(0);
  localparam logic [PHASE_W-1:0] PHASE_ACCOUNT = PHASE_W'(0);
  localparam logic [PHASE_W-1:0] PHASE_ELIGIBLE = PHASE_W'(1);
  localparam logic [PHASE_W-1:0] PHASE_PICK = PHASE_W'(2);
  localparam logic [PHASE_W-1:0] PHASE_START = PHASE_W'(3);

  localparam int TIER_W = SHARE_TIER_W;
  localparam int LLRS_W = $clog2(LLR_PER_VEC + 1);
  localparam int WORD_LLRS_W = $clog2(EGR_WORD_W / LLR_W);
  localparam int PRODUCT_W = GRP_LEN_W + LLRS_W;
  localparam int WHOLE_W = PRODUCT_W - WORD_LLRS_W + 1;
  localparam int AVAIL_CMP_W = EGR_AVAIL_W + 1;
  localparam int SLOT_UNIT_W = $clog2(GROUP_MAX);
  localparam int QR_UNIT_W = QR_CYCLES_W;
  localparam int QR_GAP = 4;
  localparam int QR_HOLD_W = $clog2(QR_GAP);
  localparam int REM_W = GRP_LEN_W + 1;
  localparam int PICKS = 2;
  localparam int QR_PICKS = 1;
  localparam int PICK_SPEC = 0;
  localparam int PICK_SAFE = 1;
  localparam int LEN_VALUES = 1 << GRP_LEN_W;

  // Frame phase
  logic [PHASE_W-1:0] phase_r;

  // Block position per context
  logic [SEQ_W-1:0] seq_r[NUM_CTX];
  logic [BLK_LEN_W-1:0] pos_r[NUM_CTX];
  logic [NUM_CTX-1:0] len_fault_r;

  // Eligibility snapshot, taken at PHASE_ELIGIBLE
  logic [NUM_CTX-1:0] run_ok;
  logic [NUM_CTX-1:0] bank_ok;
  logic [NUM_CTX-1:0] head_known;
  logic [NUM_CTX-1:0] fits;
  logic [NUM_CTX-1:0] len_ok;
  logic [LLRS_W-1:0] llrs[NUM_CTX];
  logic [NUM_CTX-1:0] flagged;
  logic [NUM_CTX-1:0] head_last;
  logic [NUM_CTX-1:0] current_bank;
  logic [NUM_CTX-1:0] apr_ok;
  logic [NUM_CTX-1:0] apr_check;
  logic [NUM_CTX-1:0] apr_stop;
  logic [NUM_CTX-1:0] ctx_runs;
  logic [NUM_CTX-1:0] block_open;
  logic apr_spec_ok;
  logic [EGR_GRP_W-1:0] words[NUM_CTX];
  logic [REM_W-1:0] rem_sat[NUM_CTX];
  logic [NUM_CTX-1:0] cand_r;
  logic [NUM_CTX-1:0] backlog_r;
  logic [NUM_CTX-1:0] len_bad_r;
  logic [EGR_GRP_W-1:0] words_r[NUM_CTX];
  logic [EGR_AVAIL_W-1:0] avail[NUM_CTX];

  // Speculative candidate: the context that started in the last frame
  logic spec_valid_r;
  logic [CTX_W-1:0] spec_ctx_r;
  logic [NUM_CTX-1:0] spec_onehot;
  logic spec_ok_r;
  logic [LLRS_W-1:0] spec_llrs_r;
  logic [EGR_AVAIL_W-1:0] spec_avail_r;
  logic [REM_W-1:0] spec_rem_r;
  logic [LEN_VALUES-1:0] spec_fit_r;
  logic [EGR_GRP_W-1:0] spec_words_r[LEN_VALUES];

  // Picks, taken at PHASE_PICK
  logic [NUM_CTX-1:0] slot_req[PICKS];
  logic [PICKS-1:0] slot_pick_valid;
  logic [CTX_W-1:0] slot_pick_ctx[PICKS];
  logic [TIER_W-1:0] slot_pick_tier[PICKS];
  logic [PICKS-1:0] pick_valid_r;
  logic [CTX_W-1:0] pick_ctx_r[PICKS];
  logic [TIER_W-1:0] pick_tier_r[PICKS];
  logic pick_spec_r;

  // Group start
  logic [GRP_LEN_W-1:0] spec_len;
  logic spec_blk_last;
  logic [GRP_LEN_W-1:0] safe_len;
  logic safe_blk_last;
  logic [GRP_LEN_W-1:0] start_len;
  logic start_blk_last;
  logic spec_go;
  logic safe_go;
  logic start;
  logic [CTX_W-1:0] start_ctx;
  logic [TIER_W-1:0] start_tier;
  vec_tag_t pick_tag[PICKS];
  logic [EGR_GRP_W-1:0] pick_words[PICKS];
  logic [EGR_GRP_W-1:0] start_words;
  vec_tag_t start_tag;
  logic start_r;
  logic [CTX_W-1:0] start_ctx_r;
  logic [TIER_W-1:0] start_tier_r;
  logic [GRP_LEN_W-1:0] start_len_r;
  logic start_blk_last_r;
  logic [EGR_GRP_W-1:0] start_words_r;
  logic rsv_r;
  logic [EGR_AVAIL_W-1:0] rsv_late_own;
  logic [EGR_AVAIL_W-1:0] rsv_late_other;

  // RATE changes
  logic [RATE_W-1:0] rate_q_r[NUM_CTX];
  logic [RATE_W-1:0] ceil_q_r[NUM_CTX];
  logic [NUM_CTX-1:0] share_change;

  // Group in progress
  logic [GRP_LEN_W-1:0] cur_left_r;
  vec_tag_t cur_tag_r;
  logic cur_blk_last_r;
  logic cur_runs;
  logic issue_next;
  logic abort;
  vec_tag_t next_tag;
  logic rd_valid_r;
  logic [NUM_CTX-1:0] busy_r;
  vec_tag_t rd_tag_r;

  // Outputs held a cycle
  logic drain_r;
  logic [CTX_W-1:0] drain_ctx_r;
  logic drain_bank_r;
  logic len_fault_out_r;
  logic [CTX_W-1:0] len_fault_ctx_r;
  logic [NUM_CTX-1:0] len_fault_pending;
  logic [CTX_W-1:0] len_fault_pick;

  // QR arbitration
  logic [NUM_CTX-1:0] qr_bank_free;
  logic [NUM_CTX-1:0] qr_cand_r;
  logic [NUM_CTX-1:0] qr_backlog_r;
  logic [NUM_CTX-1:0] qr_req[QR_PICKS];
  logic [QR_PICKS-1:0] qr_pick_valid;
  logic [CTX_W-1:0] qr_pick_ctx[QR_PICKS];
  logic [TIER_W-1:0] qr_pick_tier[QR_PICKS];
  logic qr_pick_valid_r;
  logic [CTX_W-1:0] qr_pick_ctx_r;
  logic [TIER_W-1:0] qr_pick_tier_r;
  logic [QR_HOLD_W-1:0] qr_hold_r;
  logic [CTX_W-1:0] qr_last_ctx_r;
  logic qr_grant;
  logic qr_grant_r;
  logic [CTX_W-1:0] qr_grant_ctx_r;
  logic [TIER_W-1:0] qr_grant_tier_r;
  logic load_bank_r;
  logic [SEQ_W-1:0] load_seq_r;
  logic [BLK_LEN_W-1:0] load_len_r;
  mode_t load_mode_r;
  logic qr_done_r;
  logic [CTX_W-1:0] qr_done_ctx_r;
  logic [QR_CYCLES_W-1:0] qr_done_cycles_r;

  function automatic logic state_runs(ctx_state_e state);
    return (state == CTX_RUNNING) || (state == CTX_DRAINING);
  endfunction

  function automatic logic bank_takes_load(bank_state_e state);
    return (state == BANK_FREE) || (state == BANK_DRAINING);
  endfunction

  // LLRs per vector, which is also the words of a 32-vector run
  function automatic logic [LLRS_W-1:0] vector_llrs(logic [NT_W-1:0] nt, mod_e mod);
    logic [LLRS_W-1:0] nt2;
    nt2 = LLRS_W'(nt) << 1;
    case (mod)
      MOD_QPSK:  return nt2;
      MOD_QAM16: return nt2 << 1;
      default:   return (nt2 << 1) + nt2;
    endcase
  endfunction

  // ceil(len * per_vector / 32), saturated to the reservation width
  function automatic logic [EGR_GRP_W-1:0] group_words(logic [GRP_LEN_W-1:0] len,
                                                       logic [LLRS_W-1:0] per_vector);
    logic [PRODUCT_W-1:0] product;
    logic [  WHOLE_W-1:0] whole;
    product = PRODUCT_W'(len) * PRODUCT_W'(per_vector);
    whole   = WHOLE_W'(product[PRODUCT_W-1:WORD_LLRS_W]) + WHOLE_W'(product[WORD_LLRS_W-1:0] != '0);
    return (whole > WHOLE_W'({EGR_GRP_W{1'b1}})) ? '1 : EGR_GRP_W'(whole);
  endfunction

  // Length check against what is left of the block
  function automatic logic length_fits(logic [GRP_LEN_W-1:0] grp_len, logic blk_last,
                                       logic [REM_W-1:0] rem);
    logic [REM_W-1:0] len;
    len = REM_W'(grp_len);
    return (len != '0) && (len <= REM_W'(GROUP_MAX)) && (len <= rem) && (!blk_last || len == rem);
  endfunction

  // Phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PHASE_ISSUE;
    end else begin
      phase_r <= phase_r + 1'b1;
    end
  end

  // Egress space at the sample
  // jmd_egress shows a reservation two cycles after it sees it, and ours
  // leaves at PHASE_ELIGIBLE, so the sample in that cycle misses the one in
  // flight. The reserving context loses exactly its words. Any other
  // context can lose the shared pages the reservation takes, at most one page
  // per 16 words, so we take those off as well.
  assign rsv_late_own = EGR_AVAIL_W'(start_words_r);
  assign rsv_late_other = EGR_AVAIL_W'((EGR_AVAIL_W'(start_words_r) + EGR_AVAIL_W'(EGR_PAGE_WORDS - 1))
      & ~EGR_AVAIL_W'(EGR_PAGE_WORDS - 1));

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      logic [EGR_AVAIL_W-1:0] late;
      late = !rsv_r ? '0 : (start_ctx_r == CTX_W'(c)) ? rsv_late_own : rsv_late_other;
      avail[c] = (i_egr_words_avail[c] > late) ? i_egr_words_avail[c] - late : '0;
    end
  end

  // Eligibility
  assign spec_onehot = spec_valid_r ? (NUM_CTX'(1) << spec_ctx_r) : '0;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      bank_info_t info;
      logic [BLK_LEN_W-1:0] rem;
      info = i_bank_info[c][seq_r[c][0]];
      rem = info.len - pos_r[c];
      run_ok[c] = state_runs(i_ctx_state[c]) && !len_fault_r[c] && !apr_stop[c];
      bank_ok[c] = (info.state == BANK_READY) && (info.seq == seq_r[c]);
      head_known[c] = i_grp_valid[c] && !(spec_valid_r && spec_ctx_r == CTX_W'(c));
      llrs[c] = vector_llrs(info.mode.nt, info.mode.mod);
      words[c] = group_words(i_grp_desc[c].len, llrs[c]);
      fits[c] = AVAIL_CMP_W'(words[c]) <= AVAIL_CMP_W'(avail[c]);
      rem_sat[c] = (rem > BLK_LEN_W'(GROUP_MAX + 1)) ? REM_W'(GROUP_MAX + 1) : REM_W'(rem);
      len_ok[c] = length_fits(i_grp_desc[c].len, i_grp_desc[c].blk_last, rem_sat[c]);
      ctx_runs[c] = state_runs(i_ctx_state[c]);
      block_open[c] = pos_r[c] != '0;
      flagged[c] = info.mode.apri;
      head_last[c] = i_grp_desc[c].blk_last;
      current_bank[c] = seq_r[c][0];
    end
  end

  assign apr_check = run_ok & bank_ok & ~spec_onehot & ~i_ctx_flush;

  jmd_sched_apri u_apri (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_apr_stored   (i_apr_stored),
      .i_apr_end_valid(i_apr_end_valid),
      .i_apr_end_llrs (i_apr_end_llrs),
      .o_apr_pop      (o_apr_pop),
      .o_apr_pop_ctx  (o_apr_pop_ctx),
      .i_load         (qr_grant_r),
      .i_load_ctx     (qr_grant_ctx_r),
      .i_load_bank    (load_bank_r),
      .i_load_len     (load_len_r),
      .i_load_llrs    (vector_llrs(load_mode_r.nt, load_mode_r.mod)),
      .i_flagged      (flagged),
      .i_bank         (current_bank),
      .i_llrs         (llrs),
      .i_last         (head_last),
      .o_ok           (apr_ok),
      .i_spec_sample  (phase_r == PHASE_PICK),
      .i_spec_ctx     (spec_ctx_r),
      .i_spec_last    (spec_blk_last),
      .o_spec_ok      (apr_spec_ok),
      .i_start        (start),
      .i_start_ctx    (start_ctx),
      .i_start_last   (start_blk_last),
      .i_sample       (phase_r == PHASE_ELIGIBLE),
      .i_check        (apr_check),
      .i_busy         (o_ctx_busy),
      .i_runs         (ctx_runs),
      .i_ctx_flush    (i_ctx_flush),
      .o_stop         (apr_stop),
      .o_fault        (o_apr_fault),
      .o_fault_ctx    (o_apr_fault_ctx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_r       <= '0;
      backlog_r    <= '0;
      len_bad_r    <= '0;
      spec_ok_r    <= 1'b0;
      spec_llrs_r  <= '0;
      spec_avail_r <= '0;
      spec_rem_r   <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        words_r[c] <= '0;
      end
    end else if (phase_r == PHASE_ELIGIBLE) begin
      cand_r <= run_ok & bank_ok & head_known & fits & len_ok & apr_ok & ~i_ctx_flush;
      // A context inside a block is owed the rest of it, so it holds on to
      // its credit while its next group is still arriving
      backlog_r <= run_ok & (head_known | spec_onehot | block_open) & ~i_ctx_flush;
      len_bad_r <= run_ok & bank_ok & head_known & ~len_ok & ~i_ctx_flush;
      spec_ok_r <= spec_valid_r && run_ok[spec_ctx_r] && bank_ok[spec_ctx_r]
          && !i_ctx_flush[spec_ctx_r];
      spec_llrs_r <= llrs[spec_ctx_r];
      spec_avail_r <= avail[spec_ctx_r];
      spec_rem_r <= rem_sat[spec_ctx_r];
      words_r <= words;
    end else begin
      cand_r    <= cand_r & ~i_ctx_flush;
      backlog_r <= backlog_r & ~i_ctx_flush;
      len_bad_r <= len_bad_r & ~i_ctx_flush;
    end
  end

  // Words of every possible length for the speculative candidate, so that
  // the start only has to look its real length up
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spec_fit_r <= '0;
      for (int len = 0; len < LEN_VALUES; len++) begin
        spec_words_r[len] <= '0;
      end
    end else if (phase_r == PHASE_PICK) begin
      for (int len = 0; len < LEN_VALUES; len++) begin
        logic [EGR_GRP_W-1:0] need;
        need = (len <= GROUP_MAX) ? group_words(GRP_LEN_W'(len), spec_llrs_r) : '0;
        spec_words_r[len] <= need;
        spec_fit_r[len] <= (len != 0) && (len <= GROUP_MAX) &&
            (AVAIL_CMP_W'(need) <= AVAIL_CMP_W'(spec_avail_r));
      end
    end
  end

  // A RATE write that changes either field lifts the context's deficit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        rate_q_r[c] <= '0;
        ceil_q_r[c] <= '0;
      end
    end else begin
      rate_q_r <= i_rate;
      ceil_q_r <= i_ceil;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      share_change[c] = (i_rate[c] != rate_q_r[c]) || (i_ceil[c] != ceil_q_r[c]);
    end
  end

  // Slot account
  assign slot_req[PICK_SPEC] = cand_r | (spec_ok_r ? spec_onehot : '0);
  assign slot_req[PICK_SAFE] = cand_r;

  jmd_sched_share #(
      .UNIT_W  (SLOT_UNIT_W),
      .CHARGE_W(GRP_LEN_W),
      .PICKS   (PICKS)
  ) u_slot_share (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_weight       (i_weight),
      .i_rate         (i_rate),
      .i_ceil         (i_ceil),
      .i_flush        (i_ctx_flush),
      .i_change       (share_change),
      .i_tick         (phase_r == PHASE_ACCOUNT),
      .i_grant        (start_r),
      .i_grant_ctx    (start_ctx_r),
      .i_grant_tier   (start_tier_r),
      .i_charge       (start_r),
      .i_charge_ctx   (start_ctx_r),
      .i_charge_amount(start_len_r),
      .i_backlog      (backlog_r),
      .i_req          (slot_req),
      .o_pick_valid   (slot_pick_valid),
      .o_pick_ctx     (slot_pick_ctx),
      .o_pick_tier    (slot_pick_tier)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= '0;
      pick_spec_r  <= 1'b0;
      for (int p = 0; p < PICKS; p++) begin
        pick_ctx_r[p]  <= '0;
        pick_tier_r[p] <= '0;
      end
    end else if (phase_r == PHASE_PICK) begin
      pick_valid_r <= slot_pick_valid;
      pick_ctx_r   <= slot_pick_ctx;
      pick_tier_r  <= slot_pick_tier;
      pick_spec_r  <= spec_ok_r && (slot_pick_ctx[PICK_SPEC] == spec_ctx_r);
    end
  end

  // Group decision. The speculative pick needs its real length checked here;
  // the safe pick was checked in full at PHASE_ELIGIBLE. The speculative
  // context took at PHASE_ISSUE, and its ingress head is back by PHASE_START
  // because takes leave on even cycles.
  assign spec_len = i_grp_desc[pick_ctx_r[PICK_SPEC]].len;
  assign spec_blk_last = i_grp_desc[pick_ctx_r[PICK_SPEC]].blk_last;
  assign safe_len = i_grp_desc[pick_ctx_r[PICK_SAFE]].len;
  assign safe_blk_last = i_grp_desc[pick_ctx_r[PICK_SAFE]].blk_last;

  always_comb begin
    spec_go = pick_valid_r[PICK_SPEC] && i_grp_valid[pick_ctx_r[PICK_SPEC]] &&
        state_runs(i_ctx_state[pick_ctx_r[PICK_SPEC]]) &&
        (!pick_spec_r ||
         (spec_fit_r[spec_len] && length_fits(spec_len, spec_blk_last, spec_rem_r) && apr_spec_ok));
    safe_go = pick_valid_r[PICK_SAFE] && i_grp_valid[pick_ctx_r[PICK_SAFE]] &&
        state_runs(i_ctx_state[pick_ctx_r[PICK_SAFE]]);
  end

  // Both picks' tags and words are formed in parallel and the late choice
  // between them comes last, which keeps the ingress-to-tag path short.
  always_comb begin
    for (int p = 0; p < PICKS; p++) begin
      logic [CTX_W-1:0] ctx;
      logic bank;
      logic [GRP_LEN_W-1:0] len;
      ctx = pick_ctx_r[p];
      bank = seq_r[ctx][0];
      len = (p == PICK_SPEC) ? spec_len : safe_len;
      pick_tag[p].ctx = ctx;
      pick_tag[p].bank = bank;
      pick_tag[p].epoch = i_ctx_epoch[ctx];
      pick_tag[p].seq = seq_r[ctx];
      pick_tag[p].grp_first = 1'b1;
      pick_tag[p].grp_last = len == GRP_LEN_W'(1);
      pick_tag[p].blk_last = (len == GRP_LEN_W'(1))
          && ((p == PICK_SPEC) ? spec_blk_last : safe_blk_last);
      pick_tag[p].nt = i_bank_info[ctx][bank].mode.nt;
      pick_tag[p].mod = i_bank_info[ctx][bank].mode.mod;
      pick_tag[p].k = i_bank_info[ctx][bank].mode.k;
      pick_tag[p].apri = i_bank_info[ctx][bank].mode.apri;
    end
  end

  assign pick_words[PICK_SPEC] = pick_spec_r ? spec_words_r[spec_len]
      : words_r[pick_ctx_r[PICK_SPEC]];
  assign pick_words[PICK_SAFE] = words_r[pick_ctx_r[PICK_SAFE]];

  assign start = (phase_r == PHASE_START) && (cur_left_r == '0) && (spec_go || safe_go);
  assign start_ctx = spec_go ? pick_ctx_r[PICK_SPEC] : pick_ctx_r[PICK_SAFE];
  assign start_tier = spec_go ? pick_tier_r[PICK_SPEC] : pick_tier_r[PICK_SAFE];
  assign start_len = spec_go ? spec_len : safe_len;
  assign start_blk_last = spec_go ? spec_blk_last : safe_blk_last;
  assign start_words = spec_go ? pick_words[PICK_SPEC] : pick_words[PICK_SAFE];
  assign start_tag = spec_go ? pick_tag[PICK_SPEC] : pick_tag[PICK_SAFE];

  // Group in progress. A context that stops running in mid-group loses the
  // rest of the group, which its flush will discard anyway.
  assign cur_runs = state_runs(i_ctx_state[cur_tag_r.ctx]);
  assign issue_next = (phase_r == PHASE_START) && (cur_left_r != '0) && cur_runs;
  assign abort = (phase_r == PHASE_START) && (cur_left_r != '0) && !cur_runs;

  always_comb begin
    next_tag           = cur_tag_r;
    next_tag.grp_first = 1'b0;
    next_tag.grp_last  = cur_left_r == GRP_LEN_W'(1);
    next_tag.blk_last  = (cur_left_r == GRP_LEN_W'(1)) && cur_blk_last_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_left_r     <= '0;
      cur_tag_r      <= '0;
      cur_blk_last_r <= 1'b0;
    end else if (start) begin
      cur_left_r     <= start_len - 1'b1;
      cur_tag_r      <= start_tag;
      cur_blk_last_r <= start_blk_last;
    end else if (issue_next) begin
      cur_left_r <= cur_left_r - 1'b1;
    end else if (abort) begin
      cur_left_r <= '0;
    end
  end

  // Reads leave a cycle after the decision
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      rd_tag_r   <= '0;
    end else begin
      rd_valid_r <= start || issue_next;
      if (start || issue_next) begin
        rd_tag_r <= start ? start_tag : next_tag;
      end
    end
  end

  // A context can leave RUNNING and DRAINING in the cycle its read leaves,
  // on a reset command or a fault we cannot see coming. We drop the read
  // then, because jmd_ctx takes no issue from a stopped context. This is the
  // one path from an input to an output of the issue side, and the group's
  // other vectors are dropped at the next decision.
  assign o_rd_valid = rd_valid_r && state_runs(i_ctx_state[rd_tag_r.ctx]);
  assign o_rd_tag = rd_tag_r;
  assign o_grp_take = start_r;
  assign o_grp_take_ctx = start_ctx_r;
  assign o_egr_rsv = rsv_r;
  assign o_egr_rsv_ctx = start_ctx_r;
  assign o_egr_rsv_words = start_words_r;

  // Busy follows the reads, a cycle behind the group in progress
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        busy_r[c] <= (cur_tag_r.ctx == CTX_W'(c)) && (cur_left_r != '0);
      end
    end
  end

  assign o_ctx_busy = busy_r;

  // Start bookkeeping at PHASE_ACCOUNT, as the take leaves, and the egress
  // reservation a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r          <= 1'b0;
      start_ctx_r      <= '0;
      start_tier_r     <= '0;
      start_len_r      <= '0;
      start_blk_last_r <= 1'b0;
      start_words_r    <= '0;
      rsv_r            <= 1'b0;
      spec_valid_r     <= 1'b0;
      spec_ctx_r       <= '0;
    end else begin
      start_r <= start;
      rsv_r   <= start_r;
      if (start) begin
        start_ctx_r      <= start_ctx;
        start_tier_r     <= start_tier;
        start_len_r      <= start_len;
        start_blk_last_r <= start_blk_last;
        start_words_r    <= start_words;
        spec_ctx_r       <= start_ctx;
      end
      if (phase_r == PHASE_START) begin
        spec_valid_r <= start;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        seq_r[c] <= '0;
        pos_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_ctx_flush[c]) begin
          seq_r[c] <= '0;
          pos_r[c] <= '0;
        end else if (start_r && start_ctx_r == CTX_W'(c)) begin
          if (start_blk_last_r) begin
            seq_r[c] <= seq_r[c] + 1'b1;
            pos_r[c] <= '0;
          end else begin
            pos_r[c] <= pos_r[c] + BLK_LEN_W'(start_len_r);
          end
        end
      end
    end
  end

  // Bank drain after the block's last vector
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r      <= 1'b0;
      drain_ctx_r  <= '0;
      drain_bank_r <= 1'b0;
    end else begin
      drain_r      <= o_rd_valid && o_rd_tag.blk_last;
      drain_ctx_r  <= o_rd_tag.ctx;
      drain_bank_r <= o_rd_tag.bank;
    end
  end

  assign o_bank_drain = drain_r;
  assign o_bank_drain_ctx = drain_ctx_r;
  assign o_bank_drain_bank = drain_bank_r;

  // Length faults, one per cycle, lowest context first. A fault waits for
  // the context's group in progress, which is within the block, to finish.
  always_comb begin
    len_fault_pending = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      len_fault_pending[c] = len_bad_r[c] && !len_fault_r[c] && !o_ctx_busy[c] &&
          state_runs(i_ctx_state[c]) && !i_ctx_flush[c];
    end
    len_fault_pick = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (len_fault_pending[c]) begin
        len_fault_pick = CTX_W'(c);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      len_fault_r     <= '0;
      len_fault_out_r <= 1'b0;
      len_fault_ctx_r <= '0;
    end else begin
      len_fault_out_r <= len_fault_pending != '0;
      len_fault_ctx_r <= len_fault_pick;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_ctx_flush[c]) begin
          len_fault_r[c] <= 1'b0;
        end else if (len_fault_pending != '0 && len_fault_pick == CTX_W'(c)) begin
          len_fault_r[c] <= 1'b1;
        end
      end
    end
  end

  assign o_len_fault = len_fault_out_r;
  assign o_len_fault_ctx = len_fault_ctx_r;

  // QR requests, sampled every cycle. The context granted last is held back
  // until the job queue and the bank state have seen the grant.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      qr_bank_free[c] = bank_takes_load(i_bank_info[c][i_job[c].bank].state);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qr_cand_r    <= '0;
      qr_backlog_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        qr_backlog_r[c] <= (i_ctx_state[c] == CTX_RUNNING) && i_job_valid[c] && !i_ctx_flush[c];
        qr_cand_r[c] <= (i_ctx_state[c] == CTX_RUNNING) && i_job_valid[c] && qr_bank_free[c]
            && !i_ctx_flush[c] && !(qr_hold_r != '0 && qr_last_ctx_r == CTX_W'(c));
      end
    end
  end

  assign qr_req[0] = qr_cand_r;

  // A context's next job is not ready at the pick after its own grant, so
  // the credit tier serves the context holding the most credit rather than
  // one job per turn. Jobs are charged when they finish.
  jmd_sched_share #(
      .UNIT_W     (QR_UNIT_W),
      .CHARGE_W   (QR_CYCLES_W),
      .PICKS      (QR_PICKS),
      .MOST_CREDIT(1'b1),
      .LATE_CHARGE(1'b1)
  ) u_qr_share (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_weight       (i_weight),
      .i_rate         (i_rate),
      .i_ceil         (i_ceil),
      .i_flush        (i_ctx_flush),
      .i_change       (share_change),
      .i_tick         (1'b1),
      .i_grant        (qr_grant_r),
      .i_grant_ctx    (qr_grant_ctx_r),
      .i_grant_tier   (qr_grant_tier_r),
      .i_charge       (qr_done_r),
      .i_charge_ctx   (qr_done_ctx_r),
      .i_charge_amount(qr_done_cycles_r),
      .i_backlog      (qr_backlog_r),
      .i_req          (qr_req),
      .o_pick_valid   (qr_pick_valid),
      .o_pick_ctx     (qr_pick_ctx),
      .o_pick_tier    (qr_pick_tier)
  );

  assign qr_grant = qr_pick_valid_r && i_qr_ready && (qr_hold_r == '0)
      && (i_ctx_state[qr_pick_ctx_r] == CTX_RUNNING) && i_job_valid[qr_pick_ctx_r]
      && qr_bank_free[qr_pick_ctx_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qr_pick_valid_r  <= 1'b0;
      qr_pick_ctx_r    <= '0;
      qr_pick_tier_r   <= '0;
      qr_hold_r        <= '0;
      qr_last_ctx_r    <= '0;
      qr_grant_r       <= 1'b0;
      qr_grant_ctx_r   <= '0;
      qr_grant_tier_r  <= '0;
      load_bank_r      <= 1'b0;
      load_seq_r       <= '0;
      load_len_r       <= '0;
      load_mode_r      <= '0;
      qr_done_r        <= 1'b0;
      qr_done_ctx_r    <= '0;
      qr_done_cycles_r <= '0;
    end else begin
      qr_pick_valid_r  <= qr_pick_valid[0] && !qr_grant;
      qr_pick_ctx_r    <= qr_pick_ctx[0];
      qr_pick_tier_r   <= qr_pick_tier[0];
      qr_grant_r       <= qr_grant;
      qr_grant_ctx_r   <= qr_pick_ctx_r;
      qr_grant_tier_r  <= qr_pick_tier_r;
      qr_done_r        <= i_qr_done;
      qr_done_ctx_r    <= i_qr_done_ctx;
      qr_done_cycles_r <= i_qr_done_cycles;
      if (qr_grant) begin
        qr_hold_r     <= QR_HOLD_W'(QR_GAP - 1);
        qr_last_ctx_r <= qr_pick_ctx_r;
        load_bank_r   <= i_job[qr_pick_ctx_r].bank;
        load_seq_r    <= i_job[qr_pick_ctx_r].seq;
        load_len_r    <= i_job_len[qr_pick_ctx_r];
        load_mode_r   <= i_job[qr_pick_ctx_r].mode;
      end else if (qr_hold_r != '0) begin
        qr_hold_r <= qr_hold_r - 1'b1;
      end
    end
  end

  // Grants leave a cycle after the decision
  assign o_qr_grant = qr_grant_r;
  assign o_qr_grant_ctx = qr_grant_ctx_r;
  assign o_bank_load = qr_grant_r;
  assign o_bank_load_ctx = qr_grant_ctx_r;
  assign o_bank_load_bank = load_bank_r;
  assign o_bank_load_seq = load_seq_r;
  assign o_bank_load_len = load_len_r;
  assign o_bank_load_mode = load_mode_r;

`ifndef SYNTHESIS
  logic [FRAME-2:0] issue_hist_r;
  logic [QR_GAP-2:0] grant_hist_r;
  bank_state_e issue_bank_state;
  logic [SEQ_W-1:0] issue_bank_seq;
  logic [EGR_GRP_W-1:0] rsv_words_want;
  bank_state_e grant_bank_state;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_hist_r <= '0;
      grant_hist_r <= '0;
    end else begin
      issue_hist_r <= {issue_hist_r[FRAME-3:0], o_rd_valid};
      grant_hist_r <= {grant_hist_r[QR_GAP-3:0], o_qr_grant};
    end
  end

  assign issue_bank_state = i_bank_info[o_rd_tag.ctx][o_rd_tag.bank].state;
  assign issue_bank_seq = i_bank_info[o_rd_tag.ctx][o_rd_tag.bank].seq;
  assign rsv_words_want = group_words(
      i_grp_desc[o_grp_take_ctx].len,
      vector_llrs(
          i_bank_info[o_grp_take_ctx][o_rd_tag.bank].mode.nt,
          i_bank_info[o_grp_take_ctx][o_rd_tag.bank].mode.mod)
  );
  assign grant_bank_state = i_bank_info[o_bank_load_ctx][o_bank_load_bank].state;

  a_issue_at_phase0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid |-> phase_r == PHASE_ISSUE);

  a_one_issue_per_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid |-> issue_hist_r == '0);

  a_issue_from_ready_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid |-> issue_bank_state == BANK_READY && issue_bank_seq == o_rd_tag.seq
      && o_rd_tag.bank == o_rd_tag.seq[0]);

  a_take_has_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grp_take |-> i_grp_valid[o_grp_take_ctx] && i_grp_desc[o_grp_take_ctx].len != '0
      && i_grp_desc[o_grp_take_ctx].len <= GRP_LEN_W'(GROUP_MAX));

  a_reserve_follows_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grp_take |=> o_egr_rsv && o_egr_rsv_ctx == $past(
      o_grp_take_ctx
  ) && o_egr_rsv_words == $past(
      rsv_words_want
  ));

  a_reserve_only_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_egr_rsv |-> $past(o_grp_take));

  a_reserve_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_egr_rsv |-> AVAIL_CMP_W'(o_egr_rsv_words) <= AVAIL_CMP_W'(i_egr_words_avail[o_egr_rsv_ctx])
      && !i_ctx_flush[o_egr_rsv_ctx]);

  a_no_flush_while_issuing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cur_left_r != '0 || start) |-> !i_ctx_flush[start ? start_ctx : cur_tag_r.ctx]);

  a_no_flush_at_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid_r |-> !i_ctx_flush[rd_tag_r.ctx]);

  // The job queue and the QR engine must still offer the job when the
  // registered grant reaches them
  a_grant_rules :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_qr_grant |-> i_qr_ready && o_bank_load_bank == i_job[o_qr_grant_ctx].bank
      && o_bank_load_seq == i_job[o_qr_grant_ctx].seq
      && (grant_bank_state == BANK_FREE || grant_bank_state == BANK_DRAINING));

  a_grant_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_qr_grant |-> grant_hist_r == '0);

  a_len_fault_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_len_fault |-> !o_grp_take || o_grp_take_ctx != o_len_fault_ctx);
`endif

endmodule
