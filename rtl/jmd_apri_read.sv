// Per-vector read-out of the a priori LLRs through a byte gearbox.
//
// A vector of a flagged block takes its Nt x 2 x b bytes at the reader's
// position in its context's stream, and they can span three words. The gearbox
// keeps the last word it used, and we read the others on the first two odd
// cycles after the issue, from the RAM or, before they are written, from the
// write queue or a pairing register.
module jmd_apri_read
  import jmd_pkg::*;
#(
    localparam int WORD_BITS = 2 * LLR_DATA_W,
    localparam int OFFSET_W = $clog2(APR_PAGE_WORDS * WORD_BITS / 8),
    localparam int WORD_W = $clog2(APR_PAGE_WORDS),
    localparam int BYTES_W = $clog2(LLR_PER_VEC + 1),
    localparam int ADDR_W = $clog2(APR_WORDS),
    localparam int SLOT_W = $clog2(APR_SLOTS)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_odd,
    input  logic                      i_rd_valid,
    input  vec_tag_t                  i_rd_tag,
    input  logic     [    SLOT_W-1:0] i_rd_slot,
    input  logic     [   NUM_CTX-1:0] i_ctx_flush,
    // reader position of the vector's context
    output logic                      o_plan,
    output logic     [     CTX_W-1:0] o_plan_ctx,
    output logic     [   BYTES_W-1:0] o_plan_bytes,
    output logic                      o_plan_round,
    input  logic     [APR_PAGE_W-1:0] i_plan_page,
    input  logic     [  OFFSET_W-1:0] i_plan_offset,
    input  logic     [APR_PAGE_W-1:0] i_plan_link,
    // word lookup in the pairing registers and the write queue
    output logic     [     CTX_W-1:0] o_look_ctx,
    output logic     [    ADDR_W-1:0] o_look_addr,
    input  logic                      i_look_held,
    input  logic                      i_look_hit,
    input  logic     [ WORD_BITS-1:0] i_look_data,
    // RAM read, on odd cycles only
    output logic                      o_re,
    output logic     [    ADDR_W-1:0] o_raddr,
    input  logic     [ WORD_BITS-1:0] i_rdata,
    // record for the delay RAM
    output logic                      o_rec_valid,
    output logic     [    SLOT_W-1:0] o_rec_slot,
    output logic     [ APR_REC_W-1:0] o_rec_llr
);

  localparam int WORD_BYTES = WORD_BITS / 8;
  localparam int SPAN_W = $clog2(3 * WORD_BYTES + 1);
  localparam int BYTE_W = $clog2(WORD_BYTES);
  localparam int WINDOW_W = 3 * WORD_BITS;

  // Issued vector
  logic                 req_valid_r;
  logic [    CTX_W-1:0] req_ctx_r;
  logic [  BYTES_W-1:0] req_bytes_r;
  logic                 req_round_r;
  logic [   SLOT_W-1:0] req_slot_r;

  // Plan, from the reader position to the first odd cycle
  logic [   ADDR_W-1:0] plan_w0;
  logic [   ADDR_W-1:0] plan_w1;
  logic [   ADDR_W-1:0] plan_w2;
  logic [   WORD_W-1:0] plan_word;
  logic                 plan_valid_r;
  logic                 plan_apri_r;
  logic [    CTX_W-1:0] plan_ctx_r;
  logic [   ADDR_W-1:0] plan_w0_r;
  logic [   ADDR_W-1:0] plan_w1_r;
  logic [   ADDR_W-1:0] plan_w2_r;
  logic [   BYTE_W-1:0] plan_first_r;
  logic [  BYTES_W-1:0] plan_bytes_r;
  logic [   SPAN_W-1:0] plan_span_r;
  logic                 plan_live_r;
  logic [   SLOT_W-1:0] plan_slot_r;

  // First odd cycle: reads decided
  logic                 read1;
  logic                 hit;
  logic                 need_a;
  logic                 need_b;
  logic [   ADDR_W-1:0] addr_a;
  logic                 read_b;

  // Vector in the reads and the gearbox
  logic [          3:1] step_r;
  logic                 cur_apri_r;
  logic [    CTX_W-1:0] cur_ctx_r;
  logic [   ADDR_W-1:0] cur_w0_r;
  logic [   ADDR_W-1:0] cur_w1_r;
  logic [   ADDR_W-1:0] cur_w2_r;
  logic [   ADDR_W-1:0] cur_addr_b_r;
  logic [   BYTE_W-1:0] cur_first_r;
  logic [  BYTES_W-1:0] cur_bytes_r;
  logic [          1:0] cur_last_word_r;
  logic                 cur_hit_r;
  logic                 cur_read_b_r;
  logic                 cur_live_r;
  logic [   SLOT_W-1:0] cur_slot_r;

  // Word fetch
  logic                 fetch;
  logic                 look_r;
  logic                 look_full_r;
  logic [WORD_BITS-1:0] look_data_r;
  logic [WORD_BITS-1:0] fetched;
  logic [WORD_BITS-1:0] word_a_r;
  logic                 word_a_full_r;
  logic                 word_b_full;

  // Gearbox
  logic                 res_valid_r;
  logic [    CTX_W-1:0] res_ctx_r;
  logic [   ADDR_W-1:0] res_addr_r;
  logic                 res_full_r;
  logic [WORD_BITS-1:0] res_data_r;
  logic [WORD_BITS-1:0] words           [3];
  logic [          2:0] words_full;
  logic [   ADDR_W-1:0] words_addr      [3];
  logic [ WINDOW_W-1:0] window;
  logic [ WINDOW_W-1:0] shifted;
  logic [APR_REC_W-1:0] record;

  logic                 unused_tag;
  logic                 rec_valid_r;
  logic [   SLOT_W-1:0] rec_slot_r;
  logic [APR_REC_W-1:0] rec_llr_r;

  // Issue
  assign unused_tag = ^{i_rd_tag.bank, i_rd_tag.epoch, i_rd_tag.seq, i_rd_tag.grp_first,
                        i_rd_tag.grp_last, i_rd_tag.k};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= i_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      req_ctx_r <= i_rd_tag.ctx;
      req_bytes_r <= i_rd_tag.apri ? BYTES_W'(2 * int'(i_rd_tag.nt) * bits_per_dim(
          i_rd_tag.mod
      )) : '0;
      req_round_r <= i_rd_tag.blk_last;
      req_slot_r <= i_rd_slot;
    end
  end

  // Reader position, moved on in this cycle
  assign o_plan = req_valid_r && req_bytes_r != '0;
  assign o_plan_ctx = req_ctx_r;
  assign o_plan_bytes = req_bytes_r;
  assign o_plan_round = req_round_r;

  assign plan_word = i_plan_offset[OFFSET_W-1:BYTE_W];
  assign plan_w0 = {i_plan_page, plan_word};
  always_comb begin
    logic [WORD_W:0] ahead;
    plan_w1 = {i_plan_page, plan_word + WORD_W'(1)};
    plan_w2 = {i_plan_page, plan_word + WORD_W'(2)};
    ahead   = (WORD_W + 1)'(plan_word) + (WORD_W + 1)'(1);
    if (ahead[WORD_W]) begin
      plan_w1 = {i_plan_link, ahead[WORD_W-1:0]};
    end
    ahead = (WORD_W + 1)'(plan_word) + (WORD_W + 1)'(2);
    if (ahead[WORD_W]) begin
      plan_w2 = {i_plan_link, ahead[WORD_W-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_valid_r <= 1'b0;
    end else if (req_valid_r) begin
      plan_valid_r <= 1'b1;
    end else if (i_odd) begin
      plan_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_valid_r) begin
      plan_apri_r  <= o_plan;
      plan_ctx_r   <= req_ctx_r;
      plan_w0_r    <= plan_w0;
      plan_w1_r    <= plan_w1;
      plan_w2_r    <= plan_w2;
      plan_first_r <= i_plan_offset[BYTE_W-1:0];
      plan_bytes_r <= req_bytes_r;
      plan_span_r  <= SPAN_W'(i_plan_offset[BYTE_W-1:0]) + SPAN_W'(req_bytes_r);
      plan_slot_r  <= req_slot_r;
    end
  end

  // A flushed context's vector keeps no word, and its record goes unused
  always_ff @(posedge i_clk) begin
    if (req_valid_r) begin
      plan_live_r <= !i_ctx_flush[req_ctx_r];
    end else if (i_ctx_flush[plan_ctx_r]) begin
      plan_live_r <= 1'b0;
    end
  end

  // Reads on the first two odd cycles. A kept word from a pairing register
  // serves only for bytes of its low beat. Groups start at byte 0 or 16 of a
  // word, so a vector that spans three words always finds its first one kept.
  assign read1 = plan_valid_r && i_odd;
  assign hit = res_valid_r && res_ctx_r == plan_ctx_r && res_addr_r == plan_w0_r &&
      (res_full_r || plan_span_r <= SPAN_W'(LLR_PER_BEAT));
  assign need_a = plan_apri_r && (!hit || plan_span_r > SPAN_W'(WORD_BYTES));
  assign need_b = plan_apri_r && plan_span_r > SPAN_W'(hit ? 2 * WORD_BYTES : WORD_BYTES);
  assign addr_a = hit ? plan_w1_r : plan_w0_r;
  assign read_b = step_r[2] && cur_read_b_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else begin
      step_r <= {step_r[2:1], read1};
    end
  end

  always_ff @(posedge i_clk) begin
    if (read1) begin
      cur_apri_r      <= plan_apri_r;
      cur_ctx_r       <= plan_ctx_r;
      cur_w0_r        <= plan_w0_r;
      cur_w1_r        <= plan_w1_r;
      cur_w2_r        <= plan_w2_r;
      cur_addr_b_r    <= hit ? plan_w2_r : plan_w1_r;
      cur_first_r     <= plan_first_r;
      cur_bytes_r     <= plan_bytes_r;
      cur_last_word_r <= 2'((plan_span_r - 1'b1) >> BYTE_W);
      cur_hit_r       <= plan_apri_r && hit;
      cur_read_b_r    <= need_b;
      cur_slot_r      <= plan_slot_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read1) begin
      cur_live_r <= plan_live_r && !i_ctx_flush[plan_ctx_r];
    end else if (i_ctx_flush[cur_ctx_r]) begin
      cur_live_r <= 1'b0;
    end
  end

  // Word fetch: the RAM, or the lookup when the word is not written yet
  assign fetch = (read1 && need_a) || read_b;
  assign o_look_ctx = read1 ? plan_ctx_r : cur_ctx_r;
  assign o_look_addr = read1 ? addr_a : cur_addr_b_r;
  assign o_re = fetch && !i_look_hit;
  assign o_raddr = o_look_addr;

  always_ff @(posedge i_clk) begin
    if (fetch) begin
      look_r      <= i_look_hit;
      look_full_r <= !i_look_held;
      look_data_r <= i_look_data;
    end
  end

  assign fetched = look_r ? look_data_r : i_rdata;
  assign word_b_full = look_full_r;

  always_ff @(posedge i_clk) begin
    if (step_r[1]) begin
      word_a_r      <= fetched;
      word_a_full_r <= look_full_r;
    end
  end

  // Gearbox on the fourth cycle, over the first word and the two after it
  always_comb begin
    if (cur_hit_r) begin
      words      = '{res_data_r, word_a_r, fetched};
      words_full = {word_b_full, word_a_full_r, res_full_r};
    end else begin
      words      = '{word_a_r, fetched, '0};
      words_full = {1'b0, word_b_full, word_a_full_r};
    end
  end

  assign words_addr = '{cur_w0_r, cur_w1_r, cur_w2_r};
  assign window = {words[2], words[1], words[0]};
  assign shifted = window >> {cur_first_r, 3'b000};

  always_comb begin
    for (int index = 0; index < LLR_PER_VEC; index++) begin
      record[index*LLR_W+:LLR_W] = (BYTES_W'(index) < cur_bytes_r) ?
          shifted[index*LLR_W+:LLR_W] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
    end else if (step_r[3] && cur_apri_r && cur_live_r && !i_ctx_flush[cur_ctx_r]) begin
      res_valid_r <= 1'b1;
    end else if (i_ctx_flush[res_ctx_r]) begin
      res_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_r[3] && cur_apri_r) begin
      res_ctx_r  <= cur_ctx_r;
      res_addr_r <= words_addr[cur_last_word_r];
      res_data_r <= words[cur_last_word_r];
      res_full_r <= words_full[cur_last_word_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
    end else begin
      rec_valid_r <= step_r[3];
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_r[3]) begin
      rec_slot_r <= cur_slot_r;
      rec_llr_r  <= cur_apri_r ? record : '0;
    end
  end

  assign o_rec_valid = rec_valid_r;
  assign o_rec_slot  = rec_slot_r;
  assign o_rec_llr   = rec_llr_r;

`ifndef SYNTHESIS
  a_issue_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |=> !i_rd_valid ##1 !i_rd_valid ##1 !i_rd_valid);
  a_vector_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> 2 * int'(i_rd_tag.nt) * bits_per_dim(
      i_rd_tag.mod
  ) <= LLR_PER_VEC);
  a_two_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (read1 && plan_apri_r && plan_live_r && !hit) |-> plan_span_r <= SPAN_W'(2 * WORD_BYTES));
  a_read_odd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_re |-> i_odd);
  a_plan_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_valid_r |-> !plan_valid_r);
  a_steps_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read1 |-> step_r == '0);
`endif

endmodule
