// Pairing registers and the word queue in front of the a priori RAM.
//
// The first beat of each word waits in its context's pairing register, and the
// second completes the word into a queue that writes one word on each even
// cycle. Words of several contexts can complete in consecutive cycles, and the
// queue catches up because every further word takes two more beats. The
// read-out looks up the words that are still queued or half paired.
module jmd_apri_write
  import jmd_pkg::*;
#(
    localparam int WORD_BITS = 2 * LLR_DATA_W,
    localparam int BEAT_W = $clog2(2 * APR_PAGE_WORDS),
    localparam int ADDR_W = $clog2(APR_WORDS)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_odd,
    // stored beats with their place
    input  logic                  i_beat,
    input  logic [     CTX_W-1:0] i_beat_ctx,
    input  logic [LLR_DATA_W-1:0] i_beat_data,
    input  logic [APR_PAGE_W-1:0] i_beat_page,
    input  logic [    BEAT_W-1:0] i_beat_index,
    // frees and flushes
    input  logic                  i_page_free,
    input  logic [APR_PAGE_W-1:0] i_page_free_page,
    input  logic [   NUM_CTX-1:0] i_ctx_flush,
    // RAM write, on even cycles only
    output logic                  o_we,
    output logic [    ADDR_W-1:0] o_waddr,
    output logic [ WORD_BITS-1:0] o_wdata,
    // lookup of a word not yet in the RAM
    input  logic [     CTX_W-1:0] i_look_ctx,
    input  logic [    ADDR_W-1:0] i_look_addr,
    input  logic                  i_look_held,
    output logic                  o_look_hit,
    output logic [ WORD_BITS-1:0] o_look_data
);

  // From an empty queue with every context holding a half word, w cycles of
  // beats complete at most (w + NUM_CTX) / 2 words, and at least (w - 2) / 2
  // even cycles write them
  localparam int DEPTH = NUM_CTX / 2 + 1;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int OFFSET_W = ADDR_W - APR_PAGE_W;

  logic [LLR_DATA_W-1:0] pair_r      [NUM_CTX];

  logic [     DEPTH-1:0] live_r;
  logic [     CTX_W-1:0] entry_ctx_r [  DEPTH];
  logic [    ADDR_W-1:0] entry_addr_r[  DEPTH];
  logic [ WORD_BITS-1:0] entry_data_r[  DEPTH];
  logic [     PTR_W-1:0] head_r;
  logic [     PTR_W-1:0] tail_r;
  logic [   COUNT_W-1:0] count_r;

  logic                  push;
  logic                  pop;
  logic                  head_live;
  logic [     DEPTH-1:0] kill;
  logic [     DEPTH-1:0] match;

  // Pairing
  assign push = i_beat && i_beat_index[0];

  always_ff @(posedge i_clk) begin
    if (i_beat && !i_beat_index[0]) begin
      pair_r[i_beat_ctx] <= i_beat_data;
    end
  end

  // Queue. A dead head leaves in any cycle, a live one on an even cycle.
  assign head_live = count_r != '0 && live_r[head_r];
  assign pop = count_r != '0 && (!live_r[head_r] || !i_odd);

  function automatic logic [PTR_W-1:0] step(logic [PTR_W-1:0] pointer);
    return (pointer == PTR_W'(DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  // Words of a flushed context or of a freed page are never written
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      kill[entry] = i_ctx_flush[entry_ctx_r[entry]] ||
          (i_page_free && entry_addr_r[entry][ADDR_W-1:OFFSET_W] == i_page_free_page);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r  <= '0;
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      live_r <= live_r & ~kill;
      if (pop) begin
        live_r[head_r] <= 1'b0;
        head_r <= step(head_r);
      end
      if (push) begin
        live_r[tail_r] <= 1'b1;
        tail_r <= step(tail_r);
      end
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      entry_ctx_r[tail_r]  <= i_beat_ctx;
      entry_addr_r[tail_r] <= {i_beat_page, i_beat_index[BEAT_W-1:1]};
      entry_data_r[tail_r] <= {i_beat_data, pair_r[i_beat_ctx]};
    end
  end

  assign o_we = head_live && !i_odd;
  assign o_waddr = entry_addr_r[head_r];
  assign o_wdata = entry_data_r[head_r];

  // Lookup. A held half word has only its low beat.
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      match[entry] = live_r[entry] && entry_addr_r[entry] == i_look_addr;
    end
  end

  always_comb begin
    o_look_data = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      o_look_data = o_look_data | (match[entry] ? entry_data_r[entry] : '0);
    end
    if (i_look_held) begin
      o_look_data = WORD_BITS'(pair_r[i_look_ctx]);
    end
  end

  assign o_look_hit = i_look_held || match != '0;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> (count_r != COUNT_W'(DEPTH) || pop));
  a_write_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_we |-> !i_odd);
  a_one_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match));
  a_held_not_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_look_held |-> match == '0);
  a_live_in_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r == COUNT_W'(DEPTH) || (live_r & ~occupied(
      head_r, count_r
  )) == '0);

  function automatic logic [DEPTH-1:0] occupied(logic [PTR_W-1:0] head, logic [COUNT_W-1:0] count);
    logic [DEPTH-1:0] mask;
    logic [PTR_W-1:0] pointer;
    mask = '0;
    pointer = head;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (COUNT_W'(entry) < count) begin
        mask[pointer] = 1'b1;
      end
      pointer = step(pointer);
    end
    return mask;
  endfunction
`endif

endmodule
