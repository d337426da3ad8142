// Formal harness of jmd_sched_apri
module claim_props
  import jmd_pkg::*;
#(
    localparam int LLRS_W = $clog2(LLR_PER_VEC + 1)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    // a priori stream
    input logic [   NUM_CTX-1:0] i_beat,
    input logic [   NUM_CTX-1:0] i_release,
    input logic [   NUM_CTX-1:0] i_end,
    input logic [APR_LLRS_W-1:0] i_end_llrs  [NUM_CTX],
    // blocks
    input logic                  i_load,
    input logic [     CTX_W-1:0] i_load_ctx,
    input logic                  i_load_bank,
    input logic [ BLK_LEN_W-1:0] i_load_len,
    input logic [    LLRS_W-1:0] i_load_llrs,
    input logic                  i_load_flagged,
    input logic [CHST_BANKS-1:0] i_done      [NUM_CTX],
    input logic [   NUM_CTX-1:0] i_head_last,
    // scheduler
    input logic                  i_start,
    input logic [     CTX_W-1:0] i_start_ctx,
    input logic [   NUM_CTX-1:0] i_check,
    input logic [   NUM_CTX-1:0] i_busy,
    input logic [   NUM_CTX-1:0] i_runs,
    input logic [   NUM_CTX-1:0] i_ctx_flush
);

  localparam int BEAT_LLRS_W = $clog2(LLR_PER_BEAT);
  localparam int BEATS_W = APR_LLRS_W - BEAT_LLRS_W;
  localparam int HEAD_W = BEATS_W + 1;
  localparam int HOLD = (APR_RSV_PAGES + APR_SHARED_PAGES) * 2 * APR_PAGE_WORDS;
  localparam int QUIET = FRAME;

  logic                  init_r = 1'b1;
  logic [           1:0] phase_r;

  // Scheduler side
  logic [APR_LLRS_W-1:0] block_llrs_r  [NUM_CTX] [CHST_BANKS];
  logic [    LLRS_W-1:0] vector_llrs_r [NUM_CTX] [CHST_BANKS];
  logic [CHST_BANKS-1:0] flagged_r     [NUM_CTX];
  logic [CHST_BANKS-1:0] loading_r     [NUM_CTX];
  logic [CHST_BANKS-1:0] ready_r       [NUM_CTX];
  logic [   NUM_CTX-1:0] bank_r;
  logic [   NUM_CTX-1:0] head_last_r;
  logic [   NUM_CTX-1:0] ready_now;
  logic [   NUM_CTX-1:0] flagged_now;
  logic [    LLRS_W-1:0] llrs_now      [NUM_CTX];
  logic [   BEATS_W-1:0] block_beats   [NUM_CTX];
  logic [   NUM_CTX-1:0] ok_sample_r;
  logic [   NUM_CTX-1:0] ready_sample_r;
  logic                  spec_valid_r;
  logic [           2:0] quiet_r       [NUM_CTX];
  logic                  take_r;
  logic [     CTX_W-1:0] take_ctx_r;
  logic                  take_last_r;
  logic                  take_flagged_r;
  logic [   BEATS_W-1:0] take_beats_r;
  logic [   NUM_CTX-1:0] took_r;
  logic [ APR_CNT_W-1:0] start_r       [NUM_CTX];
  logic [   BEATS_W-1:0] claimed_r     [NUM_CTX];
  logic [ APR_CNT_W-1:0] claim         [NUM_CTX];
  logic                  start_allowed;
  logic                  start_fits;

  // jmd_apri side
  logic [ APR_CNT_W-1:0] stored_r      [NUM_CTX];
  logic [ APR_CNT_W-1:0] released_r    [NUM_CTX];
  logic [    HEAD_W-1:0] head_beats_r  [NUM_CTX];
  logic [    HEAD_W-1:0] head_beats    [NUM_CTX];
  logic [   NUM_CTX-1:0] end_valid_r;
  logic [APR_LLRS_W-1:0] end_llrs_r    [NUM_CTX];
  logic [   NUM_CTX-1:0] stored_beat;
  logic [   NUM_CTX-1:0] popped;

  // Unit outputs
  logic                  pop;
  logic [     CTX_W-1:0] pop_ctx;
  logic [   NUM_CTX-1:0] ok;
  logic                  spec_ok;
  logic [   NUM_CTX-1:0] stop;
  logic                  fault;
  logic [     CTX_W-1:0] fault_ctx;

  function automatic logic [BEATS_W-1:0] beats_of(logic [APR_LLRS_W-1:0] llrs);
    return BEATS_W'((int'(llrs) + LLR_PER_BEAT - 1) / LLR_PER_BEAT);
  endfunction

  jmd_sched_apri u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_apr_stored   (stored_r),
      .i_apr_end_valid(end_valid_r),
      .i_apr_end_llrs (end_llrs_r),
      .o_apr_pop      (pop),
      .o_apr_pop_ctx  (pop_ctx),
      .i_load         (i_load),
      .i_load_ctx     (i_load_ctx),
      .i_load_bank    (i_load_bank),
      .i_load_len     (i_load_len),
      .i_load_llrs    (i_load_llrs),
      .i_flagged      (flagged_now),
      .i_bank         (bank_r),
      .i_llrs         (llrs_now),
      .i_last         (head_last_r),
      .o_ok           (ok),
      .i_spec_sample  (phase_r == 2'd2),
      .i_spec_ctx     (take_ctx_r),
      .i_spec_last    (head_last_r[take_ctx_r]),
      .o_spec_ok      (spec_ok),
      .i_start        (i_start),
      .i_start_ctx    (i_start_ctx),
      .i_start_last   (head_last_r[i_start_ctx]),
      .i_sample       (phase_r == 2'd1),
      .i_check        (i_check),
      .i_busy         (i_busy),
      .i_runs         (i_runs),
      .i_ctx_flush    (i_ctx_flush),
      .o_stop         (stop),
      .o_fault        (fault),
      .o_fault_ctx    (fault_ctx)
  );

  // Reset in the first cycle
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
    end
  end

  // Current block of each context
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ready_now[c]   = ready_r[c][bank_r[c]];
      flagged_now[c] = flagged_r[c][bank_r[c]];
      llrs_now[c]    = vector_llrs_r[c][bank_r[c]];
      block_beats[c] = beats_of(block_llrs_r[c][bank_r[c]]);
      claim[c]       = start_r[c] + APR_CNT_W'(claimed_r[c]);
    end
  end

  // Banks
  // A bank is loaded only while free and becomes ready at the earliest in the
  // cycle after its load. The block's last take frees it and moves the
  // context on to its other bank.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        loading_r[c] <= '0;
        ready_r[c]   <= '0;
      end
      bank_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_ctx_flush[c]) begin
          loading_r[c] <= '0;
          ready_r[c]   <= '0;
          bank_r[c]    <= 1'b0;
        end else begin
          for (int b = 0; b < CHST_BANKS; b++) begin
            if (loading_r[c][b] && i_done[c][b]) begin
              loading_r[c][b] <= 1'b0;
              ready_r[c][b]   <= 1'b1;
            end
          end
          if (take_r && take_ctx_r == CTX_W'(c) && take_last_r) begin
            ready_r[c][bank_r[c]] <= 1'b0;
            bank_r[c] <= !bank_r[c];
          end
        end
        if (i_load && i_load_ctx == CTX_W'(c)) begin
          loading_r[c][i_load_bank] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      block_llrs_r[i_load_ctx][i_load_bank] <= APR_LLRS_W'(int'(i_load_len) * int'(i_load_llrs));
      vector_llrs_r[i_load_ctx][i_load_bank] <= i_load_llrs;
      flagged_r[i_load_ctx][i_load_bank] <= i_load_flagged;
    end
  end

  // Head group, replaced after each take of the context
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!i_rst_n || i_ctx_flush[c] || (take_r && take_ctx_r == CTX_W'(c))) begin
        head_last_r[c] <= i_head_last[c];
      end
    end
  end

  // Eligibility samples as jmd_sched takes them. The context that took at
  // phase 0 is left to the speculative pick, since its remaining beats are
  // a cycle late.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ok_sample_r    <= '0;
      ready_sample_r <= '0;
      spec_valid_r   <= 1'b0;
    end else begin
      if (phase_r == 2'd0) begin
        spec_valid_r <= take_r;
      end
      if (phase_r == 2'd1) begin
        ready_sample_r <= ready_now & ~i_ctx_flush;
        ok_sample_r <= ok & ready_now & ~i_ctx_flush
            & ~(spec_valid_r ? NUM_CTX'(1) << take_ctx_r : '0);
      end else begin
        ok_sample_r    <= ok_sample_r & ~i_ctx_flush;
        ready_sample_r <= ready_sample_r & ~i_ctx_flush;
      end
    end
  end

  // Contexts
  // A flush comes while the context neither runs nor drains, and it runs
  // again no earlier than a frame later, because jmd_ctx enables it only
  // once its busy flags fell.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!i_rst_n || i_ctx_flush[c]) begin
        quiet_r[c] <= 3'(QUIET);
      end else if (quiet_r[c] != '0) begin
        quiet_r[c] <= quiet_r[c] - 1'b1;
      end
    end
  end

  // Starts
  // A start comes at phase 3, from the safe pick sampled at phase 1 or from
  // the speculative pick of the context that took at phase 0. Groups other
  // than the block's last are full and never run past the block.
  always_comb begin
    start_fits = head_last_r[i_start_ctx] || !flagged_now[i_start_ctx]
        || int'(claimed_r[i_start_ctx]) + int'(llrs_now[i_start_ctx])
        <= int'(block_beats[i_start_ctx]);
    start_allowed = ok_sample_r[i_start_ctx]
        || (spec_valid_r && take_ctx_r == i_start_ctx && ready_sample_r[i_start_ctx] && spec_ok);
  end

  always_comb begin
    if (i_rst_n) begin
      m_start_phase : assume (!i_start || phase_r == 2'd3);
      m_start_allowed : assume (!i_start || (start_allowed && start_fits && i_runs[i_start_ctx]));
      m_load_free : assume (!i_load || (!loading_r[i_load_ctx][i_load_bank]
          && !ready_r[i_load_ctx][i_load_bank]));
      m_load_llrs : assume (!i_load || (i_load_llrs != '0 && int'(i_load_llrs) <= LLR_PER_VEC));
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_runs
    always_comb begin
      if (i_rst_n) begin
        m_flush_quiet : assume (!i_runs[c] || (quiet_r[c] == '0 && !i_ctx_flush[c]));
      end
    end
  end

  // Takes and the shadow claim
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r         <= 1'b0;
      take_ctx_r     <= '0;
      take_last_r    <= 1'b0;
      take_flagged_r <= 1'b0;
      take_beats_r   <= '0;
    end else begin
      take_r <= i_start;
      if (i_start) begin
        take_ctx_r     <= i_start_ctx;
        take_last_r    <= head_last_r[i_start_ctx];
        take_flagged_r <= flagged_now[i_start_ctx];
        take_beats_r   <= head_last_r[i_start_ctx]
            ? block_beats[i_start_ctx] - claimed_r[i_start_ctx] : BEATS_W'(llrs_now[i_start_ctx]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      took_r <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        start_r[c]   <= '0;
        claimed_r[c] <= '0;
      end
    end else begin
      took_r <= take_r ? NUM_CTX'(1) << take_ctx_r : '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_ctx_flush[c]) begin
          start_r[c]   <= '0;
          claimed_r[c] <= '0;
        end else if (take_r && take_flagged_r && take_ctx_r == CTX_W'(c)) begin
          if (take_last_r) begin
            start_r[c]   <= start_r[c] + APR_CNT_W'(block_beats[c]);
            claimed_r[c] <= '0;
          end else begin
            claimed_r[c] <= claimed_r[c] + BEATS_W'(llrs_now[c]);
          end
        end
      end
    end
  end

  // Stored beats
  // A context stores a beat only while it holds fewer than HOLD beats that
  // the read-out has not released, and the read-out releases only claimed
  // beats. Each block end is the length of an a priori block whose beats
  // are stored, counted from the end of the last block popped. A pop shows
  // the next end, if any, from the following cycle.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      stored_beat[c] = i_beat[c] && int'(APR_CNT_W'(stored_r[c] - released_r[c])) < HOLD;
      popped[c] = pop && pop_ctx == CTX_W'(c);
      head_beats[c] = head_beats_r[c] + HEAD_W'(stored_beat[c])
          - (popped[c] ? HEAD_W'(beats_of(end_llrs_r[c])) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!i_rst_n || i_ctx_flush[c]) begin
        stored_r[c]     <= '0;
        released_r[c]   <= '0;
        head_beats_r[c] <= '0;
        end_valid_r[c]  <= 1'b0;
      end else begin
        stored_r[c] <= stored_r[c] + APR_CNT_W'(stored_beat[c]);
        if (i_release[c] && released_r[c] != claim[c]) begin
          released_r[c] <= released_r[c] + 1'b1;
        end
        head_beats_r[c] <= head_beats[c];
        if (!end_valid_r[c] || popped[c]) begin
          end_valid_r[c] <= i_end[c] && i_end_llrs[c] != '0
              && HEAD_W'(beats_of(i_end_llrs[c])) <= head_beats[c];
          end_llrs_r[c] <= i_end_llrs[c];
        end
      end
    end
  end

  // Properties
  always_comb begin
    if (i_rst_n) begin
      p_pop_present : assert (!pop || end_valid_r[pop_ctx]);
      p_pop_last : assert (pop == (take_r && take_flagged_r && take_last_r)
          && (!pop || pop_ctx == take_ctx_r));
      p_take_stored : assert (!(take_r && take_flagged_r)
          || BEATS_W'(APR_CNT_W'(stored_r[take_ctx_r] - claim[take_ctx_r])) >= take_beats_r);
      p_last_end : assert (!(take_r && take_flagged_r && take_last_r)
          || (end_valid_r[take_ctx_r]
          && end_llrs_r[take_ctx_r] == block_llrs_r[take_ctx_r][bank_r[take_ctx_r]]));
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    always_comb begin
      if (i_rst_n) begin
        p_claim : assert (u_dut.claim_r[c] == claim[c]);
        p_within_stored : assert (int'(APR_CNT_W'(stored_r[c] - u_dut.claim_r[c])) <= HOLD);
      end
    end

    // Invariants for the induction
    always_comb begin
      if (i_rst_n) begin
        h_claimed : assert (u_dut.claimed_r[c] == claimed_r[c]);
        h_rest : assert (!ready_now[c] || took_r[c] || u_dut.rest_r[c] == block_beats[c] - claimed_r[c]);
        h_claimed_block : assert (ready_now[c] && flagged_now[c] ? claimed_r[c] <= block_beats[c]
            : claimed_r[c] == '0);
        h_released : assert (int'(APR_CNT_W'(claim[c] - released_r[c]))
            <= int'(APR_CNT_W'(stored_r[c] - released_r[c])));
        h_hold : assert (int'(APR_CNT_W'(stored_r[c] - released_r[c])) <= HOLD);
        h_head : assert (APR_CNT_W'(head_beats_r[c]) == APR_CNT_W'(stored_r[c] - start_r[c])
            && int'(head_beats_r[c]) <= HOLD + int'(claimed_r[c]));
        h_end : assert (!end_valid_r[c] || HEAD_W'(beats_of(end_llrs_r[c])) <= head_beats_r[c]);
        h_ready : assert ((loading_r[c] & ready_r[c]) == '0);
      end
    end

    for (genvar b = 0; b < CHST_BANKS; b++) begin : g_bank
      always_comb begin
        if (i_rst_n) begin
          h_block : assert (!(loading_r[c][b] || ready_r[c][b])
              || u_dut.block_llrs_r[c][b] == block_llrs_r[c][b]);
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      h_take_phase : assert (!take_r || phase_r == 2'd0);
      h_take_fits : assert (!take_r || (ready_now[take_ctx_r]
          && (take_last_r ? take_beats_r == block_beats[take_ctx_r] - claimed_r[take_ctx_r]
          : take_beats_r == BEATS_W'(llrs_now[take_ctx_r])
          && (!take_flagged_r || claimed_r[take_ctx_r] + take_beats_r <= block_beats[take_ctx_r]))));
      h_take : assert (u_dut.take_r == take_r && (!take_r || (u_dut.take_ctx_r == take_ctx_r
          && u_dut.take_last_r == take_last_r && u_dut.take_apri_r == take_flagged_r
          && u_dut.take_beats_r == take_beats_r)));
    end
  end

  // Cases the proof must reach
  always_comb begin
    if (i_rst_n) begin
      c_pop : cover (pop && take_beats_r > 1);
      c_waited : cover (phase_r == 2'd1 && ready_now[0] && flagged_now[0] && head_last_r[0]
          && end_valid_r[0] && !ok[0] && !u_dut.bad[0]);
      c_fault : cover (fault);
    end
  end

endmodule
