// LLR packer that places each vector's LLRs into 256-bit words in stream order.
//
// Groups arrive whole and one after another, so one open word serves every
// context. A vector completes up to two words, and the last vector of a group
// also flushes the open word, so up to three words queue here for the
// even-cycle RAM writes. A group's last word carries its beat count and TLAST,
// and a partial last beat keeps its byte count in byte 15 of that beat, which
// never holds an LLR there.
module jmd_egress_pack
  import jmd_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  soft_vec_t                  i_vec,
    input  logic      [   EPOCH_W-1:0] i_ctx_epoch   [NUM_CTX],
    input  logic      [   NUM_CTX-1:0] i_ctx_flush,
    output logic                       o_wr_valid,
    output logic      [     CTX_W-1:0] o_wr_ctx,
    output logic      [EGR_WORD_W-1:0] o_wr_data,
    output logic      [EGR_META_W-1:0] o_wr_meta,
    input  logic                       i_wr_pop,
    output logic                       o_stat_vec,
    output logic      [     CTX_W-1:0] o_stat_vec_ctx
);

  localparam int WORD_BYTES = EGR_WORD_W / LLR_W;
  localparam int BEAT_BYTES = LLR_PER_BEAT;
  localparam int FILL_W = $clog2(WORD_BYTES);
  localparam int BEAT_FILL_W = $clog2(BEAT_BYTES);
  localparam int MAX_WORDS = (2 * WORD_BYTES + LLR_PER_VEC - 1) / WORD_BYTES;
  localparam int WORD_COUNT_W = $clog2(MAX_WORDS + 1);
  localparam int COMBINED_BYTES = MAX_WORDS * WORD_BYTES;
  localparam int TOTAL_W = $clog2(COMBINED_BYTES);
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int COUNT_W = QUEUE_W + 1;
  localparam int LLR_COUNT_W = $clog2(LLR_PER_VEC + 1);

  // Input register
  logic                                      in_valid_r;
  soft_vec_t                                 in_vec_r;
  logic      [         CTX_W-1:0]            ctx;

  // Open word
  logic                                      open_r;
  logic      [         CTX_W-1:0]            open_ctx_r;
  logic      [       EPOCH_W-1:0]            open_epoch_r;
  logic      [        FILL_W-1:0]            fill_r;
  logic      [    WORD_BYTES-1:0][LLR_W-1:0] open_word_r;

  // Packing
  logic      [   LLR_COUNT_W-1:0]            llr_count;
  logic      [        FILL_W-1:0]            fill;
  logic      [COMBINED_BYTES-1:0][LLR_W-1:0] placed;
  logic      [COMBINED_BYTES-1:0][LLR_W-1:0] combined;
  logic      [       TOTAL_W-1:0]            total;
  logic      [        FILL_W-1:0]            rest;
  logic      [  WORD_COUNT_W-1:0]            full_words;
  logic      [  WORD_COUNT_W-1:0]            word_count;
  logic      [  WORD_COUNT_W-1:0]            final_word;
  logic                                      accept;

  // Write queue
  logic      [         CTX_W-1:0]            queue_ctx_r  [QUEUE_DEPTH];
  logic      [    EGR_WORD_W-1:0]            queue_data_r [QUEUE_DEPTH];
  logic      [    EGR_META_W-1:0]            queue_meta_r [QUEUE_DEPTH];
  logic      [   QUEUE_DEPTH-1:0]            queue_dead_r;
  logic      [       QUEUE_W-1:0]            head_r;
  logic      [       COUNT_W-1:0]            count_r;
  logic                                      head_dead;
  logic                                      pop;
  logic                                      stat_vec_r;
  logic      [         CTX_W-1:0]            stat_ctx_r;

  // Input register, stale vectors dropped here
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid && (i_vec.tag.epoch == i_ctx_epoch[i_vec.tag.ctx]) &&
          !i_ctx_flush[i_vec.tag.ctx];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_vec_r <= i_vec;
    end
  end

  assign ctx = in_vec_r.tag.ctx;
  assign accept = in_valid_r && !i_ctx_flush[ctx];

  // LLRs per vector
  always_comb begin
    case (in_vec_r.tag.mod)
      MOD_QPSK: llr_count = LLR_COUNT_W'(in_vec_r.tag.nt) << 1;
      MOD_QAM16: llr_count = LLR_COUNT_W'(in_vec_r.tag.nt) << 2;
      default:
      llr_count = (LLR_COUNT_W'(in_vec_r.tag.nt) << 2) + (LLR_COUNT_W'(in_vec_r.tag.nt) << 1);
    endcase
  end

  assign fill = in_vec_r.tag.grp_first ? '0 : fill_r;

  // Placement behind the open word
  always_comb begin
    placed = '0;
    for (int llr = 0; llr < LLR_PER_VEC; llr++) begin
      if (LLR_COUNT_W'(llr) < llr_count) begin
        placed[llr] = in_vec_r.llr[llr];
      end
    end
    placed   = placed << (LLR_W * int'(fill));
    combined = placed;
    if (!in_vec_r.tag.grp_first) begin
      combined[WORD_BYTES-1:0] = combined[WORD_BYTES-1:0] | open_word_r;
    end
  end

  assign total = TOTAL_W'(fill) + TOTAL_W'(llr_count);
  assign rest = total[FILL_W-1:0];
  assign full_words = WORD_COUNT_W'(total >> FILL_W);
  assign word_count = full_words + WORD_COUNT_W'(in_vec_r.tag.grp_last && rest != '0);
  assign final_word = word_count - 1'b1;

  // Open word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (accept) begin
      open_r <= !in_vec_r.tag.grp_last;
    end else if (open_r && i_ctx_flush[open_ctx_r]) begin
      open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      open_ctx_r   <= ctx;
      open_epoch_r <= in_vec_r.tag.epoch;
      fill_r       <= rest;
      open_word_r  <= combined[int'(full_words)*WORD_BYTES+:WORD_BYTES];
    end
  end

  // Write queue
  assign head_dead = count_r != '0 && queue_dead_r[head_r];
  assign pop = (i_wr_pop && count_r != '0) || head_dead;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r       <= '0;
      count_r      <= '0;
      queue_dead_r <= '0;
    end else begin
      head_r  <= head_r + QUEUE_W'(pop);
      count_r <= count_r - COUNT_W'(pop) + (accept ? COUNT_W'(word_count) : '0);
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (i_ctx_flush[queue_ctx_r[entry]]) begin
          queue_dead_r[entry] <= 1'b1;
        end
      end
      if (accept) begin
        for (int word = 0; word < MAX_WORDS; word++) begin
          if (word < int'(word_count)) begin
            queue_dead_r[QUEUE_W'(head_r+QUEUE_W'(count_r)+QUEUE_W'(word))] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      for (int word = 0; word < MAX_WORDS; word++) begin
        if (word < int'(word_count)) begin
          logic [QUEUE_W-1:0] slot;
          logic [EGR_WORD_W-1:0] data;
          logic [EGR_META_W-1:0] meta;
          slot = QUEUE_W'(head_r + QUEUE_W'(count_r) + QUEUE_W'(word));
          data = combined[word*WORD_BYTES+:WORD_BYTES];
          meta = '0;
          if (word == int'(final_word) && in_vec_r.tag.grp_last) begin
            meta[EGR_META_HALF] = rest != '0 && rest <= FILL_W'(BEAT_BYTES);
            meta[EGR_META_LAST] = in_vec_r.tag.blk_last;
            meta[EGR_META_PARTIAL] = in_vec_r.tag.blk_last && total[BEAT_FILL_W-1:0] != '0;
            if (meta[EGR_META_PARTIAL]) begin
              if (meta[EGR_META_HALF]) begin
                data[BEAT_BYTES*LLR_W-1-:LLR_W] = LLR_W'(total[BEAT_FILL_W-1:0]);
              end else begin
                data[EGR_WORD_W-1-:LLR_W] = LLR_W'(total[BEAT_FILL_W-1:0]);
              end
            end
          end
          queue_ctx_r[slot]  <= ctx;
          queue_data_r[slot] <= data;
          queue_meta_r[slot] <= meta;
        end
      end
    end
  end

  assign o_wr_valid = count_r != '0 && !queue_dead_r[head_r];
  assign o_wr_ctx   = queue_ctx_r[head_r];
  assign o_wr_data  = queue_data_r[head_r];
  assign o_wr_meta  = queue_meta_r[head_r];

  // Statistics
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_vec_r <= 1'b0;
    end else begin
      stat_vec_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      stat_ctx_r <= ctx;
    end
  end

  assign o_stat_vec     = stat_vec_r;
  assign o_stat_vec_ctx = stat_ctx_r;

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> int'(count_r) - int'(pop) + int'(word_count) <= QUEUE_DEPTH);
  a_group_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && !in_vec_r.tag.grp_first) |-> open_r && open_ctx_r == ctx);
  // A fault or a reset cuts its context's group short for good, so a group may
  // start over an open one only if that one belongs to another context or to
  // an old epoch
  a_group_starts_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && in_vec_r.tag.grp_first && open_r) |->
      open_ctx_r != ctx || open_epoch_r != i_ctx_epoch[open_ctx_r]);
  a_inner_group_whole_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && in_vec_r.tag.grp_last && !in_vec_r.tag.blk_last) |-> rest == '0);
  a_vectors_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |=> !i_valid ##1 !i_valid ##1 !i_valid);
  a_llr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> llr_count != '0 && llr_count <= LLR_COUNT_W'(LLR_PER_VEC));
`endif

endmodule
