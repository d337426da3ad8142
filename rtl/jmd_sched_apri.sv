// A priori check of the scheduler.
//
// Every context has a claim pointer into its stream of stored a priori beats,
// and each take of a flagged group moves it by the group's beats, so a group
// is eligible when the stored count is far enough ahead of the claim. A
// block's last group moves the pointer to the block's last beat and also needs
// the block end at the head of the context's queue with the block's LLR
// count. An end of another count, or more beats than the block takes without
// an end, faults the context under the rules of the length check.
module jmd_sched_apri
  import jmd_pkg::*;
#(
    localparam int LLRS_W = $clog2(LLR_PER_VEC + 1)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // jmd_apri
    input  logic [ APR_CNT_W-1:0] i_apr_stored   [NUM_CTX],
    input  logic [   NUM_CTX-1:0] i_apr_end_valid,
    input  logic [APR_LLRS_W-1:0] i_apr_end_llrs [NUM_CTX],
    output logic                  o_apr_pop,
    output logic [     CTX_W-1:0] o_apr_pop_ctx,
    // block lengths from the QR grant
    input  logic                  i_load,
    input  logic [     CTX_W-1:0] i_load_ctx,
    input  logic                  i_load_bank,
    input  logic [ BLK_LEN_W-1:0] i_load_len,
    input  logic [    LLRS_W-1:0] i_load_llrs,
    // current block and head group of each context
    input  logic [   NUM_CTX-1:0] i_flagged,
    input  logic [   NUM_CTX-1:0] i_bank,
    input  logic [    LLRS_W-1:0] i_llrs         [NUM_CTX],
    input  logic [   NUM_CTX-1:0] i_last,
    output logic [   NUM_CTX-1:0] o_ok,
    // speculative candidate
    input  logic                  i_spec_sample,
    input  logic [     CTX_W-1:0] i_spec_ctx,
    input  logic                  i_spec_last,
    output logic                  o_spec_ok,
    // group start, a cycle ahead of its take
    input  logic                  i_start,
    input  logic [     CTX_W-1:0] i_start_ctx,
    input  logic                  i_start_last,
    // faults
    input  logic                  i_sample,
    input  logic [   NUM_CTX-1:0] i_check,
    input  logic [   NUM_CTX-1:0] i_busy,
    input  logic [   NUM_CTX-1:0] i_runs,
    input  logic [   NUM_CTX-1:0] i_ctx_flush,
    output logic [   NUM_CTX-1:0] o_stop,
    output logic                  o_fault,
    output logic [     CTX_W-1:0] o_fault_ctx
);

  localparam int BEAT_LLRS_W = $clog2(LLR_PER_BEAT);
  localparam int BEATS_W = APR_LLRS_W - BEAT_LLRS_W;
  localparam int PAGE_BEATS = 2 * APR_PAGE_WORDS;
  localparam int HOLD_BEATS = (APR_RSV_PAGES + APR_SHARED_PAGES) * PAGE_BEATS;

  // Block lengths in LLRs, one per bank
  logic [APR_LLRS_W-1:0] block_llrs_r   [NUM_CTX] [CHST_BANKS];

  // Stream positions
  logic [ APR_CNT_W-1:0] claim_r        [NUM_CTX];
  logic [   BEATS_W-1:0] claimed_r      [NUM_CTX];
  logic [   BEATS_W-1:0] rest_r         [NUM_CTX];

  // Eligibility
  logic [APR_LLRS_W-1:0] block_llrs     [NUM_CTX];
  logic [ APR_CNT_W-1:0] have           [NUM_CTX];
  logic [   NUM_CTX-1:0] bad;
  logic [   NUM_CTX-1:0] full_ok;
  logic [   NUM_CTX-1:0] last_ok;

  // Speculative candidate
  logic                  spec_flagged_r;
  logic                  spec_bad_r;
  logic                  spec_full_ok_r;
  logic                  spec_last_ok_r;

  // Take
  logic                  take_r;
  logic [     CTX_W-1:0] take_ctx_r;
  logic                  take_last_r;
  logic                  take_apri_r;
  logic [   BEATS_W-1:0] take_beats_r;

  // Faults
  logic [   NUM_CTX-1:0] bad_r;
  logic [   NUM_CTX-1:0] fault_r;
  logic [   NUM_CTX-1:0] fault_pending;
  logic [     CTX_W-1:0] fault_pick;
  logic                  fault_out_r;
  logic [     CTX_W-1:0] fault_ctx_r;

  function automatic logic [BEATS_W-1:0] block_beats(logic [APR_LLRS_W-1:0] llrs);
    return llrs[APR_LLRS_W-1:BEAT_LLRS_W] + BEATS_W'(llrs[BEAT_LLRS_W-1:0] != '0);
  endfunction

  // Block lengths
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      block_llrs_r[i_load_ctx][i_load_bank] <= APR_LLRS_W'(i_load_len) * APR_LLRS_W'(i_load_llrs);
    end
  end

  // Beats of the block that no take has claimed yet. The register follows the
  // claim a cycle late. Only the context that took a group in the previous
  // cycle can see that, and it is not sampled in that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        rest_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        rest_r[c] <= block_beats(block_llrs_r[c][i_bank[c]]) - claimed_r[c];
      end
    end
  end

  // Eligibility
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      block_llrs[c] = block_llrs_r[c][i_bank[c]];
      have[c] = i_apr_stored[c] - claim_r[c];
      bad[c] = i_flagged[c] && (i_apr_end_valid[c] ? i_apr_end_llrs[c] != block_llrs[c]
          : BEATS_W'(have[c]) > rest_r[c]);
      full_ok[c] = BEATS_W'(have[c]) >= BEATS_W'(i_llrs[c]);
      last_ok[c] = i_apr_end_valid[c] && BEATS_W'(have[c]) >= rest_r[c];
      o_ok[c] = !i_flagged[c] || (!bad[c] && (i_last[c] ? last_ok[c] : full_ok[c]));
    end
  end

  // Speculative candidate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spec_flagged_r <= 1'b0;
      spec_bad_r     <= 1'b0;
      spec_full_ok_r <= 1'b0;
      spec_last_ok_r <= 1'b0;
    end else if (i_spec_sample) begin
      spec_flagged_r <= i_flagged[i_spec_ctx];
      spec_bad_r     <= bad[i_spec_ctx];
      spec_full_ok_r <= full_ok[i_spec_ctx];
      spec_last_ok_r <= last_ok[i_spec_ctx];
    end
  end

  assign o_spec_ok = !spec_flagged_r || (!spec_bad_r && (i_spec_last ? spec_last_ok_r
      : spec_full_ok_r));

  // Take
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r       <= 1'b0;
      take_ctx_r   <= '0;
      take_last_r  <= 1'b0;
      take_apri_r  <= 1'b0;
      take_beats_r <= '0;
    end else begin
      take_r <= i_start;
      if (i_start) begin
        take_ctx_r   <= i_start_ctx;
        take_last_r  <= i_start_last;
        take_apri_r  <= i_flagged[i_start_ctx];
        take_beats_r <= i_start_last ? rest_r[i_start_ctx] : BEATS_W'(i_llrs[i_start_ctx]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        claim_r[c]   <= '0;
        claimed_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_ctx_flush[c]) begin
          claim_r[c]   <= '0;
          claimed_r[c] <= '0;
        end else if (take_r && take_apri_r && take_ctx_r == CTX_W'(c)) begin
          claim_r[c]   <= claim_r[c] + APR_CNT_W'(take_beats_r);
          claimed_r[c] <= take_last_r ? '0 : claimed_r[c] + take_beats_r;
        end
      end
    end
  end

  assign o_apr_pop = take_r && take_apri_r && take_last_r;
  assign o_apr_pop_ctx = take_ctx_r;

  // Faults, one per cycle and lowest context first, once the context's group
  // in progress has finished
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_r <= '0;
    end else if (i_sample) begin
      bad_r <= bad & i_check & ~i_ctx_flush;
    end else begin
      bad_r <= bad_r & ~i_ctx_flush;
    end
  end

  always_comb begin
    fault_pending = bad_r & ~fault_r & ~i_busy & i_runs & ~i_ctx_flush;
    fault_pick = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (fault_pending[c]) begin
        fault_pick = CTX_W'(c);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_r     <= '0;
      fault_out_r <= 1'b0;
      fault_ctx_r <= '0;
    end else begin
      fault_out_r <= fault_pending != '0;
      fault_ctx_r <= fault_pick;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_ctx_flush[c]) begin
          fault_r[c] <= 1'b0;
        end else if (fault_pending != '0 && fault_pick == CTX_W'(c)) begin
          fault_r[c] <= 1'b1;
        end
      end
    end
  end

  assign o_stop = fault_r;
  assign o_fault = fault_out_r;
  assign o_fault_ctx = fault_ctx_r;

`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_check
    a_claim_within_stored :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(have[c]) <= HOLD_BEATS);
  end

  a_pop_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_apr_pop |-> i_apr_end_valid[o_apr_pop_ctx]);

  a_take_within_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_r && take_apri_r |-> BEATS_W'(have[take_ctx_r]) >= take_beats_r
      && (!take_last_r || i_apr_end_llrs[take_ctx_r] == block_llrs[take_ctx_r]));
`endif

endmodule
