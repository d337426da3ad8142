// Concurrent assertions of the jmd_sched_apri formal properties
module claim_sva
  import jmd_pkg::*;
#(
    localparam int LLRS_W = $clog2(LLR_PER_VEC + 1)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [ APR_CNT_W-1:0] i_apr_stored   [NUM_CTX],
    input logic [   NUM_CTX-1:0] i_apr_end_valid,
    input logic [APR_LLRS_W-1:0] i_apr_end_llrs [NUM_CTX],
    input logic                  i_apr_pop,
    input logic [     CTX_W-1:0] i_apr_pop_ctx,
    input logic                  i_load,
    input logic [     CTX_W-1:0] i_load_ctx,
    input logic                  i_load_bank,
    input logic [ BLK_LEN_W-1:0] i_load_len,
    input logic [    LLRS_W-1:0] i_load_llrs,
    input logic [   NUM_CTX-1:0] i_flagged,
    input logic [   NUM_CTX-1:0] i_bank,
    input logic [    LLRS_W-1:0] i_llrs         [NUM_CTX],
    input logic                  i_start,
    input logic [     CTX_W-1:0] i_start_ctx,
    input logic                  i_start_last,
    input logic [   NUM_CTX-1:0] i_ctx_flush,
    // unit internals
    input logic [ APR_CNT_W-1:0] i_claim        [NUM_CTX]
);

  localparam int BEAT_LLRS_W = $clog2(LLR_PER_BEAT);
  localparam int BEATS_W = APR_LLRS_W - BEAT_LLRS_W;
  localparam int HOLD = (APR_RSV_PAGES + APR_SHARED_PAGES) * 2 * APR_PAGE_WORDS;

  logic [APR_LLRS_W-1:0] block_llrs_r  [NUM_CTX] [CHST_BANKS];
  logic                  take_r;
  logic [     CTX_W-1:0] take_ctx_r;
  logic                  take_last_r;
  logic                  take_flagged_r;
  logic [   BEATS_W-1:0] take_beats_r;
  logic [APR_LLRS_W-1:0] take_llrs_r;
  logic [ APR_CNT_W-1:0] take_block_r;
  logic [ APR_CNT_W-1:0] start_r       [NUM_CTX];
  logic [   BEATS_W-1:0] claimed_r     [NUM_CTX];
  logic [ APR_CNT_W-1:0] claim         [NUM_CTX];

  function automatic logic [BEATS_W-1:0] beats_of(logic [APR_LLRS_W-1:0] llrs);
    return BEATS_W'((int'(llrs) + LLR_PER_BEAT - 1) / LLR_PER_BEAT);
  endfunction

  // Block lengths
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      block_llrs_r[i_load_ctx][i_load_bank] <= APR_LLRS_W'(int'(i_load_len) * int'(i_load_llrs));
    end
  end

  // Takes and the shadow claim
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= 1'b0;
    end else begin
      take_r <= i_start;
    end
    if (i_start) begin
      take_ctx_r     <= i_start_ctx;
      take_last_r    <= i_start_last;
      take_flagged_r <= i_flagged[i_start_ctx];
      take_llrs_r    <= block_llrs_r[i_start_ctx][i_bank[i_start_ctx]];
      take_block_r   <= APR_CNT_W'(beats_of(block_llrs_r[i_start_ctx][i_bank[i_start_ctx]]));
      take_beats_r   <= i_start_last
          ? beats_of(block_llrs_r[i_start_ctx][i_bank[i_start_ctx]]) - claimed_r[i_start_ctx]
          : BEATS_W'(i_llrs[i_start_ctx]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!i_rst_n || i_ctx_flush[c]) begin
        start_r[c]   <= '0;
        claimed_r[c] <= '0;
      end else if (take_r && take_flagged_r && take_ctx_r == CTX_W'(c)) begin
        if (take_last_r) begin
          start_r[c]   <= start_r[c] + take_block_r;
          claimed_r[c] <= '0;
        end else begin
          claimed_r[c] <= claimed_r[c] + take_beats_r;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      claim[c] = start_r[c] + APR_CNT_W'(claimed_r[c]);
    end
  end

  // Properties
  a_pop_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apr_pop |-> i_apr_end_valid[i_apr_pop_ctx]);
  a_pop_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apr_pop == (take_r && take_flagged_r && take_last_r)
      && (!i_apr_pop || i_apr_pop_ctx == take_ctx_r));
  a_take_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_r && take_flagged_r
      |-> BEATS_W'(APR_CNT_W'(i_apr_stored[take_ctx_r] - claim[take_ctx_r])) >= take_beats_r);
  a_last_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_r && take_flagged_r && take_last_r
      |-> i_apr_end_valid[take_ctx_r] && i_apr_end_llrs[take_ctx_r] == take_llrs_r);

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    a_claim :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim[c] == claim[c]);
    a_within_stored :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(APR_CNT_W'(i_apr_stored[c] - i_claim[c])) <= HOLD);
  end

endmodule
