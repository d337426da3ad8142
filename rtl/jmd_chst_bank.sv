// State of one (context, bank) channel-state slot.
//
// The bank walks FREE, LOADING, READY, DRAINING and back to FREE, or goes
// from DRAINING straight to LOADING. Each store has a release flag that is
// set while the store holds nothing the pipeline still needs: all flags are
// set in FREE, cleared when the block becomes READY, and set one by one as
// the block's last vector reads each store. A LOADING bank accepts a write to
// a store only once its flag is set, so the next block's QR can overlap the
// old block's drain.
module jmd_chst_bank
  import jmd_pkg::*;
#(
    parameter int STORES = NUM_LEVELS + 2
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_load,
    input  logic       [    SEQ_W-1:0] i_load_seq,
    input  logic       [BLK_LEN_W-1:0] i_load_len,
    input  mode_t                      i_load_mode,
    input  logic                       i_done,
    input  logic                       i_drain,
    input  logic                       i_flush,
    input  logic       [   STORES-1:0] i_release,
    output bank_info_t                 o_info,
    output logic       [   STORES-1:0] o_writable,
    output logic       [   STORES-1:0] o_readable
);

  bank_state_e                 state_r;
  bank_state_e                 state_nxt;
  logic        [   STORES-1:0] released_r;
  logic        [   STORES-1:0] released_nxt;
  logic                        load_taken;
  logic        [    SEQ_W-1:0] seq_r;
  logic        [BLK_LEN_W-1:0] len_r;
  mode_t                       mode_r;

  // Next state
  always_comb begin
    state_nxt = state_r;
    released_nxt = released_r | i_release;
    load_taken = 1'b0;

    case (state_r)
      BANK_FREE: begin
        if (i_load) begin
          state_nxt  = BANK_LOADING;
          load_taken = 1'b1;
        end
      end
      BANK_LOADING: begin
        if (i_done) begin
          state_nxt    = BANK_READY;
          released_nxt = '0;
        end
      end
      BANK_READY: begin
        if (i_drain) begin
          state_nxt = BANK_DRAINING;
        end
      end
      default: begin
        if (i_load) begin
          state_nxt  = BANK_LOADING;
          load_taken = 1'b1;
        end else if (&released_nxt) begin
          state_nxt = BANK_FREE;
        end
      end
    endcase

    if (i_flush) begin
      state_nxt = BANK_FREE;
      released_nxt = '1;
      load_taken = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= BANK_FREE;
      released_r <= '1;
      seq_r <= '0;
      len_r <= '0;
      mode_r <= '0;
    end else begin
      state_r <= state_nxt;
      released_r <= released_nxt;
      if (load_taken) begin
        seq_r  <= i_load_seq;
        len_r  <= i_load_len;
        mode_r <= i_load_mode;
      end
    end
  end

  // Outputs
  assign o_info.state = state_r;
  assign o_info.seq   = seq_r;
  assign o_info.len   = len_r;
  assign o_info.mode  = mode_r;

  assign o_writable   = (state_r == BANK_LOADING) ? released_r : '0;
  assign o_readable   = (state_r == BANK_FREE) ? '0 : ~released_r;

`ifndef SYNTHESIS
  function automatic logic legal_step(bank_state_e from, bank_state_e to, logic flush);
    case (from)
      BANK_FREE: return to == BANK_FREE || to == BANK_LOADING;
      BANK_LOADING: return to == BANK_LOADING || to == BANK_READY || (flush && to == BANK_FREE);
      BANK_READY: return to == BANK_READY || to == BANK_DRAINING || (flush && to == BANK_FREE);
      default: return to != BANK_READY;
    endcase
  endfunction

  a_legal_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) legal_step(state_r, state_nxt, i_flush));
  a_free_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == BANK_FREE |-> &released_r);
  a_load_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load |-> state_r == BANK_FREE || state_r == BANK_DRAINING);
  a_done_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done |-> state_r == BANK_LOADING && &released_r);
  a_drain_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain |-> state_r == BANK_READY);
  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_release & ~o_readable) == '0);
  a_flush_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush |-> !i_load && !i_done && !i_drain);
`endif

endmodule
