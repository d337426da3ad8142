// A priori stream slave with the stored-beat counts and the block-end queues.
//
// A beat is stored when its context is open and holds a credit in the cycle it
// is accepted, and goes to the page chain a cycle later. A stored TLAST beat
// closes the context's open block into its queue of block ends, and an end
// that finds the queue full faults the context instead.
module jmd_apri_rx
  import jmd_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_apr_tvalid,
    input  logic       [  LLR_DATA_W-1:0] i_apr_tdata,
    input  logic       [LLR_PER_BEAT-1:0] i_apr_tkeep,
    input  logic       [       CTX_W-1:0] i_apr_tdest,
    input  logic                          i_apr_tlast,
    input  ctx_state_e                    i_ctx_state   [NUM_CTX],
    input  logic       [     NUM_CTX-1:0] i_ctx_flush,
    input  logic       [     NUM_CTX-1:0] i_credit_avail,
    output logic                          o_consume,
    output logic       [       CTX_W-1:0] o_consume_ctx,
    output logic                          o_beat,
    output logic       [       CTX_W-1:0] o_beat_ctx,
    output logic       [  LLR_DATA_W-1:0] o_beat_data,
    output logic       [   APR_CNT_W-1:0] o_stored      [NUM_CTX],
    output logic       [     NUM_CTX-1:0] o_end_valid,
    output logic       [  APR_LLRS_W-1:0] o_end_llrs    [NUM_CTX],
    input  logic                          i_pop,
    input  logic       [       CTX_W-1:0] i_pop_ctx,
    output logic                          o_stat_drop,
    output logic       [       CTX_W-1:0] o_stat_ctx,
    output logic                          o_fault,
    output logic       [       CTX_W-1:0] o_fault_ctx
);

  localparam int ENDS = APR_ENDS;
  localparam int ENDS_W = $clog2(ENDS + 1);
  localparam int ENTRY_W = $clog2(ENDS);
  localparam int KEEP_W = $clog2(LLR_PER_BEAT + 1);
  localparam int BEATS_W = APR_LLRS_W - $clog2(LLR_PER_BEAT);
  // Saturates one below the top, so that an overlong block's end still fits
  localparam logic [BEATS_W-1:0] BEATS_MAX = {{(BEATS_W - 1) {1'b1}}, 1'b0};

  logic                    accept_open;
  logic                    accept_store;
  logic                    accept_drop;

  // Port register
  logic                    in_stored_r;
  logic [  LLR_DATA_W-1:0] in_data_r;
  logic [LLR_PER_BEAT-1:0] in_keep_r;
  logic [       CTX_W-1:0] in_ctx_r;
  logic                    in_last_r;

  logic                    store;
  logic [      KEEP_W-1:0] keep_count;
  logic [  APR_LLRS_W-1:0] end_llrs;
  logic                    end_push;
  logic                    end_full;
  logic                    end_pop_here;

  logic [   APR_CNT_W-1:0] stored_r     [NUM_CTX];
  logic [     BEATS_W-1:0] open_beats_r [NUM_CTX];
  logic [      ENDS_W-1:0] end_count_r  [NUM_CTX];
  logic [  APR_LLRS_W-1:0] end_queue_r  [NUM_CTX] [ENDS];

  logic                    stat_drop_r;
  logic [       CTX_W-1:0] stat_ctx_r;
  logic                    fault_r;
  logic [       CTX_W-1:0] fault_ctx_r;

  // Store or drop in the cycle of acceptance, which takes the credit
  assign accept_open = i_ctx_state[i_apr_tdest] == CTX_RUNNING ||
      i_ctx_state[i_apr_tdest] == CTX_DRAINING;
  assign accept_store = i_apr_tvalid && accept_open && i_credit_avail[i_apr_tdest] &&
      !i_ctx_flush[i_apr_tdest];
  assign accept_drop = i_apr_tvalid && !accept_store;

  assign o_consume = accept_store;
  assign o_consume_ctx = i_apr_tdest;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_stored_r <= 1'b0;
    end else begin
      in_stored_r <= accept_store;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept_store) begin
      in_data_r <= i_apr_tdata;
      in_keep_r <= i_apr_tkeep;
      in_ctx_r  <= i_apr_tdest;
      in_last_r <= i_apr_tlast;
    end
  end

  // A flush in the next cycle discards the beat with the rest of its context
  assign store = in_stored_r && !i_ctx_flush[in_ctx_r];

  assign o_beat = store;
  assign o_beat_ctx = in_ctx_r;
  assign o_beat_data = in_data_r;

  // Block end of a stored TLAST beat. A TKEEP of zero counts as a full beat.
  always_comb begin
    keep_count = '0;
    for (int byte_index = 0; byte_index < LLR_PER_BEAT; byte_index++) begin
      keep_count = keep_count + KEEP_W'(in_keep_r[byte_index]);
    end
    if (in_keep_r == '0) begin
      keep_count = KEEP_W'(LLR_PER_BEAT);
    end
  end

  assign end_llrs = {open_beats_r[in_ctx_r], {($clog2(
      LLR_PER_BEAT
  )) {1'b0}}} + APR_LLRS_W'(keep_count);
  // A pop in the same cycle makes room
  assign end_pop_here = i_pop && i_pop_ctx == in_ctx_r;
  assign end_full = end_count_r[in_ctx_r] == ENDS_W'(ENDS) && !end_pop_here;
  assign end_push = store && in_last_r;

  // Stored beats and open blocks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        stored_r[ctx]     <= '0;
        open_beats_r[ctx] <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (i_ctx_flush[ctx]) begin
          stored_r[ctx]     <= '0;
          open_beats_r[ctx] <= '0;
        end else if (store && in_ctx_r == CTX_W'(ctx)) begin
          stored_r[ctx] <= stored_r[ctx] + 1'b1;
          if (in_last_r) begin
            open_beats_r[ctx] <= '0;
          end else if (open_beats_r[ctx] != BEATS_MAX) begin
            open_beats_r[ctx] <= open_beats_r[ctx] + 1'b1;
          end
        end
      end
    end
  end

  // Block-end queues, head at entry 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        end_count_r[ctx] <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        logic push;
        logic pop;
        push = end_push && in_ctx_r == CTX_W'(ctx) && !end_full;
        pop  = i_pop && i_pop_ctx == CTX_W'(ctx) && end_count_r[ctx] != '0;
        if (i_ctx_flush[ctx]) begin
          end_count_r[ctx] <= '0;
        end else begin
          end_count_r[ctx] <= end_count_r[ctx] + ENDS_W'(push) - ENDS_W'(pop);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      logic               push;
      logic               pop;
      logic [ENTRY_W-1:0] fill;
      push = end_push && in_ctx_r == CTX_W'(ctx) && !end_full;
      pop  = i_pop && i_pop_ctx == CTX_W'(ctx) && end_count_r[ctx] != '0;
      fill = ENTRY_W'(end_count_r[ctx] - ENDS_W'(pop));
      if (pop) begin
        for (int entry = 0; entry < ENDS - 1; entry++) begin
          end_queue_r[ctx][entry] <= end_queue_r[ctx][entry+1];
        end
      end
      if (push) begin
        end_queue_r[ctx][fill] <= end_llrs;
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      o_stored[ctx]    = stored_r[ctx];
      o_end_valid[ctx] = end_count_r[ctx] != '0;
      o_end_llrs[ctx]  = end_queue_r[ctx][0];
    end
  end

  // Drops and the fifth block end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_drop_r <= 1'b0;
      fault_r     <= 1'b0;
    end else begin
      stat_drop_r <= accept_drop;
      fault_r     <= end_push && end_full;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept_drop) begin
      stat_ctx_r <= i_apr_tdest;
    end
    if (end_push && end_full) begin
      fault_ctx_r <= in_ctx_r;
    end
  end

  assign o_stat_drop = stat_drop_r;
  assign o_stat_ctx  = stat_ctx_r;
  assign o_fault     = fault_r;
  assign o_fault_ctx = fault_ctx_r;

`ifndef SYNTHESIS
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_check
    a_ends_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) end_count_r[ctx] <= ENDS_W'(ENDS));
  end

  a_pop_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_pop && !i_ctx_flush[i_pop_ctx]) |-> o_end_valid[i_pop_ctx]);
`endif

endmodule
