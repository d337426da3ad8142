// LLR stream output with downstream credits, beat buffer and word release.
//
// A picked word is read from the egress RAM and gives the beats the pick asked
// for in the next cycle: both, only the low one (a half word, or a full word
// on a single credit) or only the high one (the rest of a half-sent word).
// The beats wait in a four-entry buffer that drives the stream, so
// backpressure never reaches the RAM read. A word is released when its last
// beat is accepted.
module jmd_egress_out
  import jmd_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // pick, with the RAM data one cycle later
    input  logic                    i_pick,
    input  logic [       CTX_W-1:0] i_pick_ctx,
    input  logic [  EGR_META_W-1:0] i_pick_meta,
    input  logic                    i_pick_low,
    input  logic                    i_pick_high,
    input  logic [  EGR_PAGE_W-1:0] i_pick_page,
    input  logic [EGR_OFFSET_W-1:0] i_pick_slot,
    input  logic [  EGR_WORD_W-1:0] i_rdata,
    output logic                    o_room,
    output logic [     NUM_CTX-1:0] o_credit_one,
    output logic [     NUM_CTX-1:0] o_credit_two,
    output logic [     NUM_CTX-1:0] o_idle,
    // release of a word whose last beat left
    output logic                    o_release,
    output logic [       CTX_W-1:0] o_release_ctx,
    output logic [  EGR_PAGE_W-1:0] o_release_page,
    output logic [EGR_OFFSET_W-1:0] o_release_slot,
    // stream and credits
    output logic                    o_llr_tvalid,
    input  logic                    i_llr_tready,
    output logic [  LLR_DATA_W-1:0] o_llr_tdata,
    output logic [LLR_PER_BEAT-1:0] o_llr_tkeep,
    output logic                    o_llr_tlast,
    output logic [       CTX_W-1:0] o_llr_tid,
    input  logic                    i_lcr_valid,
    input  logic [       CTX_W-1:0] i_lcr_ctx,
    input  logic [    CREDIT_W-1:0] i_lcr_count,
    output logic                    o_stat_blk,
    output logic [       CTX_W-1:0] o_stat_blk_ctx
);

  localparam int DEPTH = 4;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = PTR_W + 1;
  localparam int LLR_CREDIT_W = 16;
  localparam int INFLIGHT_W = $clog2(DEPTH + 3);
  localparam int KEEP_W = $clog2(LLR_PER_BEAT);
  localparam int WORD_BEATS = EGR_WORD_W / LLR_DATA_W;
  localparam int BEATS_W = $clog2(WORD_BEATS + 1);

  typedef struct packed {
    logic [LLR_DATA_W-1:0]   data;
    logic [LLR_PER_BEAT-1:0] keep;
    logic                    last;
    logic [CTX_W-1:0]        ctx;
    logic                    release_word;
    logic [EGR_PAGE_W-1:0]   page;
    logic [EGR_OFFSET_W-1:0] slot;
  } beat_t;

  logic                     picked_r;
  logic  [       CTX_W-1:0] picked_ctx_r;
  logic  [  EGR_META_W-1:0] picked_meta_r;
  logic                     picked_low_r;
  logic                     picked_high_r;
  logic  [  EGR_PAGE_W-1:0] picked_page_r;
  logic  [EGR_OFFSET_W-1:0] picked_slot_r;
  beat_t                    beat_low;
  beat_t                    beat_high;
  logic  [     BEATS_W-1:0] push_count;
  beat_t                    buffer_r       [  DEPTH];
  logic  [       PTR_W-1:0] head_r;
  logic  [     COUNT_W-1:0] count_r;
  logic                     accept;
  logic  [LLR_CREDIT_W-1:0] credit_r       [NUM_CTX];
  logic  [  INFLIGHT_W-1:0] inflight_r     [NUM_CTX];
  logic                     stat_blk_r;
  logic  [       CTX_W-1:0] stat_blk_ctx_r;

  // Beats of the word read in the previous cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      picked_r <= 1'b0;
    end else begin
      picked_r <= i_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pick) begin
      picked_ctx_r  <= i_pick_ctx;
      picked_meta_r <= i_pick_meta;
      picked_low_r  <= i_pick_low;
      picked_high_r <= i_pick_high;
      picked_page_r <= i_pick_page;
      picked_slot_r <= i_pick_slot;
    end
  end

  // The byte count of a partial last beat sits in its top byte, which we
  // clear before the beat leaves.
  function automatic beat_t make_beat(logic [LLR_DATA_W-1:0] data, logic is_last, logic is_partial);
    beat_t beat;
    logic [KEEP_W-1:0] bytes;
    beat = '0;
    beat.data = data;
    beat.keep = '1;
    if (is_last) begin
      beat.last = 1'b1;
      if (is_partial) begin
        bytes = data[LLR_DATA_W-LLR_W+:KEEP_W];
        beat.data[LLR_DATA_W-1-:LLR_W] = '0;
        beat.keep = (LLR_PER_BEAT'(1) << bytes) - 1'b1;
      end
    end
    return beat;
  endfunction

  always_comb begin
    logic half;
    half = picked_meta_r[EGR_META_HALF];
    beat_low = make_beat(
      i_rdata[LLR_DATA_W-1:0],
      half && picked_meta_r[EGR_META_LAST],
      half && picked_meta_r[EGR_META_PARTIAL]
    );
    beat_high = make_beat(
      i_rdata[EGR_WORD_W-1:LLR_DATA_W],
      picked_meta_r[EGR_META_LAST],
      picked_meta_r[EGR_META_PARTIAL]
    );
    beat_low.ctx = picked_ctx_r;
    beat_low.release_word = half;
    beat_low.page = picked_page_r;
    beat_low.slot = picked_slot_r;
    beat_high.ctx = picked_ctx_r;
    beat_high.release_word = 1'b1;
    beat_high.page = picked_page_r;
    beat_high.slot = picked_slot_r;
    push_count = picked_r ? BEATS_W'(picked_low_r) + BEATS_W'(picked_high_r) : '0;
  end

  // Beat buffer
  assign accept = o_llr_tvalid && i_llr_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_r + PTR_W'(accept);
      count_r <= count_r + COUNT_W'(push_count) - COUNT_W'(accept);
    end
  end

  always_ff @(posedge i_clk) begin
    if (picked_r && picked_low_r) begin
      buffer_r[PTR_W'(head_r+PTR_W'(count_r))] <= beat_low;
    end
    if (picked_r && picked_high_r) begin
      buffer_r[PTR_W'(head_r+PTR_W'(count_r)+PTR_W'(picked_low_r))] <= beat_high;
    end
  end

  // A pick needs room for two beats. Picks come at most every other cycle,
  // so the previous pick has already landed in count_r.
  assign o_room = count_r <= COUNT_W'(DEPTH - WORD_BEATS);

  assign o_llr_tvalid = i_rst_n && count_r != '0;
  assign o_llr_tdata = buffer_r[head_r].data;
  assign o_llr_tkeep = buffer_r[head_r].keep;
  assign o_llr_tlast = buffer_r[head_r].last;
  assign o_llr_tid = buffer_r[head_r].ctx;

  assign o_release = accept && buffer_r[head_r].release_word;
  assign o_release_ctx = buffer_r[head_r].ctx;
  assign o_release_page = buffer_r[head_r].page;
  assign o_release_slot = buffer_r[head_r].slot;

  // Credits and beats in flight per context. A pick is charged in the cycle
  // after it, from the registered pick, to keep the arbiter out of the credit
  // adders. Picks are at least two cycles apart, so the next pick already
  // sees the charge.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        credit_r[ctx]   <= '0;
        inflight_r[ctx] <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        logic               pick_here;
        logic [BEATS_W-1:0] beats;
        logic               grant_here;
        logic               accept_here;
        pick_here = picked_r && picked_ctx_r == CTX_W'(ctx);
        beats = BEATS_W'(picked_low_r) + BEATS_W'(picked_high_r);
        grant_here = i_lcr_valid && i_lcr_ctx == CTX_W'(ctx);
        accept_here = accept && buffer_r[head_r].ctx == CTX_W'(ctx);
        credit_r[ctx] <= credit_r[ctx] +
            (grant_here ? LLR_CREDIT_W'(i_lcr_count) : '0) -
            (pick_here ? LLR_CREDIT_W'(beats) : '0);
        inflight_r[ctx] <= inflight_r[ctx] + (pick_here ? INFLIGHT_W'(beats) : '0) -
            INFLIGHT_W'(accept_here);
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      o_credit_one[ctx] = credit_r[ctx] != '0;
      o_credit_two[ctx] = credit_r[ctx] > LLR_CREDIT_W'(1);
      o_idle[ctx] = inflight_r[ctx] == '0;
    end
  end

  // Block statistics
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_blk_r <= 1'b0;
    end else begin
      stat_blk_r <= accept && o_llr_tlast;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept && o_llr_tlast) begin
      stat_blk_ctx_r <= o_llr_tid;
    end
  end

  assign o_stat_blk = stat_blk_r;
  assign o_stat_blk_ctx = stat_blk_ctx_r;

`ifndef SYNTHESIS
  logic [LLR_DATA_W-1:0] tdata_q;
  logic [LLR_PER_BEAT-1:0] tkeep_q;
  logic tlast_q;
  logic [CTX_W-1:0] tid_q;
  logic stalled_q;

  always_ff @(posedge i_clk) begin
    tdata_q <= o_llr_tdata;
    tkeep_q <= o_llr_tkeep;
    tlast_q <= o_llr_tlast;
    tid_q <= o_llr_tid;
    stalled_q <= i_rst_n && o_llr_tvalid && !i_llr_tready;
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_check
    a_credit_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_lcr_valid && i_lcr_ctx == CTX_W'(ctx)) |->
        int'(credit_r[ctx]) + int'(i_lcr_count) <= 2 ** LLR_CREDIT_W - 1);
    a_pick_within_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_pick && i_pick_ctx == CTX_W'(ctx)) |->
        int'(credit_r[ctx]) >= int'(i_pick_low) + int'(i_pick_high));
  end

  a_pick_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick |-> (i_pick_low || i_pick_high) &&
      !(i_pick_meta[EGR_META_HALF] && i_pick_high) && !(i_pick_meta[EGR_META_HALF] && !i_pick_low));
  a_pick_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick |-> o_room && !picked_r);
  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
  a_tvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stalled_q |-> o_llr_tvalid);
  a_tdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stalled_q |-> o_llr_tdata == tdata_q && o_llr_tkeep == tkeep_q &&
      o_llr_tlast == tlast_q && o_llr_tid == tid_q);
  for (genvar byte_idx = 0; byte_idx < LLR_PER_BEAT; byte_idx++) begin : g_keep_check
    a_zero_outside_keep :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_llr_tvalid && !o_llr_tkeep[byte_idx]) |-> o_llr_tdata[byte_idx*LLR_W+:LLR_W] == '0);
  end

  a_no_tvalid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_llr_tvalid);
`endif

endmodule
