// Sample stream receiver that pairs beats into vectors and checks the protocol.
//
// The first beat of a vector is held until its second beat arrives, and the
// completed vector is presented for one cycle with its word held until the
// next completion, at least two cycles later. The credit is taken on the first
// beat and refunded when the partial vector is broken by a protocol error, so
// it stays held while the vector waits for its second beat.
module jmd_ingress_rx
  import jmd_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_smp_tvalid,
    input  logic       [SMP_DATA_W-1:0] i_smp_tdata,
    input  logic       [     CTX_W-1:0] i_smp_tdest,
    input  logic       [           1:0] i_smp_tuser,
    input  logic                        i_smp_tlast,
    input  ctx_state_e                  i_ctx_state   [NUM_CTX],
    input  logic       [   NUM_CTX-1:0] i_ctx_enable,
    input  logic       [   NUM_CTX-1:0] i_ctx_flush,
    input  logic       [   NUM_CTX-1:0] i_credit_avail,
    output logic                        o_consume,
    output logic       [     CTX_W-1:0] o_consume_ctx,
    output logic                        o_refund,
    output logic       [     CTX_W-1:0] o_refund_ctx,
    output logic                        o_held,
    output logic       [     CTX_W-1:0] o_held_ctx,
    output logic                        o_vec_valid,
    output logic       [     CTX_W-1:0] o_vec_ctx,
    output logic                        o_vec_stored,
    output logic                        o_vec_last,
    output logic       [SMP_WORD_W-1:0] o_vec_data,
    output logic                        o_stat_drop,
    output logic                        o_stat_proto,
    output logic       [     CTX_W-1:0] o_stat_ctx
);

  localparam int USER_FIRST_BLOCK = 0;
  localparam int USER_FIRST_BEAT = 1;

  logic                  beat;
  logic                  first_beat;
  logic                  state_open;
  logic                  take_credit;
  logic                  pending_flushed;

  logic                  pending_r;
  logic [     CTX_W-1:0] pending_ctx_r;
  logic                  pending_user_r;
  logic                  pending_stored_r;
  logic [SMP_DATA_W-1:0] pending_data_r;
  logic [   NUM_CTX-1:0] block_open_r;
  logic [   NUM_CTX-1:0] block_open_nxt;

  logic                  complete;
  logic                  broken;
  logic                  stray;
  logic                  stored;
  logic                  block_mismatch;
  logic                  drop;
  logic                  proto;
  logic [     CTX_W-1:0] proto_ctx;

  logic                  vec_valid_r;
  logic [     CTX_W-1:0] vec_ctx_r;
  logic                  vec_stored_r;
  logic                  vec_last_r;
  logic [SMP_WORD_W-1:0] vec_data_r;
  logic                  stat_drop_r;
  logic                  stat_proto_r;
  logic [     CTX_W-1:0] stat_ctx_r;

  // Beat classification
  assign beat = i_smp_tvalid && i_rst_n;
  assign first_beat = beat && i_smp_tuser[USER_FIRST_BEAT];
  assign pending_flushed = pending_r && i_ctx_flush[pending_ctx_r];

  assign state_open = (i_ctx_state[i_smp_tdest] == CTX_RUNNING) ||
      (i_ctx_state[i_smp_tdest] == CTX_DRAINING);
  assign take_credit = first_beat && state_open && i_credit_avail[i_smp_tdest] &&
      !i_ctx_flush[i_smp_tdest];

  assign complete = beat && !i_smp_tuser[USER_FIRST_BEAT] && pending_r &&
      (i_smp_tdest == pending_ctx_r);
  assign stray = beat && !i_smp_tuser[USER_FIRST_BEAT] && !pending_r;
  assign broken = beat && pending_r && (i_smp_tuser[USER_FIRST_BEAT] ||
      (i_smp_tdest != pending_ctx_r));

  assign stored = pending_stored_r && !pending_flushed;
  assign block_mismatch = pending_user_r == block_open_r[pending_ctx_r];
  assign drop = complete && !stored;
  assign proto = stray || broken || (complete && stored && block_mismatch);
  assign proto_ctx = stray ? i_smp_tdest : pending_ctx_r;

  // Credit use
  assign o_consume = take_credit;
  assign o_consume_ctx = i_smp_tdest;
  assign o_refund = broken && stored;
  assign o_refund_ctx = pending_ctx_r;

  // Any beat settles the partial vector, so without one its credit stays held
  assign o_held = pending_stored_r && !pending_flushed && !beat;
  assign o_held_ctx = pending_ctx_r;

  // Partial vector
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r        <= 1'b0;
      pending_stored_r <= 1'b0;
    end else if (first_beat) begin
      pending_r        <= 1'b1;
      pending_stored_r <= take_credit;
    end else if (beat) begin
      pending_r        <= 1'b0;
      pending_stored_r <= 1'b0;
    end else if (pending_flushed) begin
      pending_stored_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_beat) begin
      pending_ctx_r  <= i_smp_tdest;
      pending_user_r <= i_smp_tuser[USER_FIRST_BLOCK];
      pending_data_r <= i_smp_tdata;
    end
  end

  // Block state follows TLAST of every complete vector, stored or not
  always_comb begin
    block_open_nxt = block_open_r;
    if (complete) begin
      block_open_nxt[pending_ctx_r] = !i_smp_tlast;
    end
    block_open_nxt = block_open_nxt & ~i_ctx_enable & ~i_ctx_flush;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_open_r <= '0;
    end else begin
      block_open_r <= block_open_nxt;
    end
  end

  // Completed vector
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vec_valid_r  <= 1'b0;
      stat_drop_r  <= 1'b0;
      stat_proto_r <= 1'b0;
    end else begin
      vec_valid_r  <= complete;
      stat_drop_r  <= drop;
      stat_proto_r <= proto;
    end
  end

  always_ff @(posedge i_clk) begin
    if (complete) begin
      vec_ctx_r    <= pending_ctx_r;
      vec_stored_r <= stored;
      vec_last_r   <= i_smp_tlast;
    end
    if (complete && stored) begin
      vec_data_r <= SMP_WORD_W'({i_smp_tdata, pending_data_r});
    end
    if (drop || proto) begin
      stat_ctx_r <= drop ? pending_ctx_r : proto_ctx;
    end
  end

  assign o_vec_valid  = vec_valid_r;
  assign o_vec_ctx    = vec_ctx_r;
  assign o_vec_stored = vec_stored_r;
  assign o_vec_last   = vec_last_r;
  assign o_vec_data   = vec_data_r;
  assign o_stat_drop  = stat_drop_r;
  assign o_stat_proto = stat_proto_r;
  assign o_stat_ctx   = stat_ctx_r;

`ifndef SYNTHESIS
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(drop && proto));
  a_vectors_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) complete |=> !complete);
`endif

endmodule
