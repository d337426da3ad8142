// Concurrent assertions of the jmd_chst_bank formal properties
module bank_sva
  import jmd_pkg::*;
#(
    parameter int STORES = 3
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_load,
    input logic       [    SEQ_W-1:0] i_load_seq,
    input logic       [BLK_LEN_W-1:0] i_load_len,
    input mode_t                      i_load_mode,
    input logic                       i_done,
    input logic                       i_flush,
    input logic       [   STORES-1:0] i_release,
    input bank_info_t                 i_info,
    input logic       [   STORES-1:0] i_writable,
    input logic       [   STORES-1:0] i_readable,
    // bank internals
    input logic       [   STORES-1:0] i_released
);

  bank_state_e state;
  logic        load_taken;

  assign state = i_info.state;
  assign load_taken = i_load && !i_flush && (state == BANK_FREE || state == BANK_DRAINING);

  // Flags
  a_free_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state == BANK_FREE |-> &i_released);
  a_writable_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_writable != '0 |-> state == BANK_LOADING);
  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_writable & i_readable) == '0);

  // Transitions
  a_from_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state == BANK_FREE |=> state == BANK_FREE || state == BANK_LOADING);
  a_from_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state == BANK_LOADING |=> state == BANK_LOADING || state == BANK_READY ||
      (state == BANK_FREE && $past(
      i_flush
  )));
  a_from_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state == BANK_READY |=> state == BANK_READY || state == BANK_DRAINING ||
      (state == BANK_FREE && $past(
      i_flush
  )));
  a_from_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state == BANK_DRAINING |=> state != BANK_READY);
  a_ready_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state != BANK_READY && !(state == BANK_LOADING && i_done) |=> state != BANK_READY);
  a_ready_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state != BANK_READY ##1 state == BANK_READY |-> i_released == '0);
  a_free_after_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state == BANK_DRAINING && !i_flush && (i_released | i_release) != '1 |=>
      state != BANK_FREE);

  // Release flags
  a_release_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_flush |=> (i_released & ~$past(
      i_released
  ) & ~$past(
      i_release
  )) == '0);
  a_release_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(state == BANK_LOADING && i_done) |=> ($past(
      i_released
  ) & ~i_released) == '0);

  // Block fields
  a_info_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_taken |=> i_info.seq == $past(
      i_load_seq
  ) && i_info.len == $past(
      i_load_len
  ) && i_info.mode == $past(
      i_load_mode
  ));
  a_info_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !load_taken |=> $stable(
      i_info.seq
  ) && $stable(
      i_info.len
  ) && $stable(
      i_info.mode
  ));

endmodule
