// Formal harness of jmd_chst_bank
module bank_props
  import jmd_pkg::*;
#(
    parameter int STORES = 3
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_load,
    input logic  [    SEQ_W-1:0] i_load_seq,
    input logic  [BLK_LEN_W-1:0] i_load_len,
    input mode_t                 i_load_mode,
    input logic                  i_done,
    input logic                  i_drain,
    input logic                  i_flush,
    input logic  [   STORES-1:0] i_release
);

  logic                        init_r = 1'b1;
  bank_info_t                  info;
  logic        [   STORES-1:0] writable;
  logic        [   STORES-1:0] readable;
  bank_state_e                 state;
  logic        [   STORES-1:0] released;
  logic                        load_taken;
  logic                        past_valid_r;
  bank_state_e                 past_state_r;
  logic        [   STORES-1:0] past_released_r;
  logic                        past_load_taken_r;
  logic                        past_done_r;
  logic                        past_flush_r;
  logic        [   STORES-1:0] past_release_r;
  bank_info_t                  past_info_r;
  logic        [    SEQ_W-1:0] past_load_seq_r;
  logic        [BLK_LEN_W-1:0] past_load_len_r;
  mode_t                       past_load_mode_r;

  jmd_chst_bank #(
      .STORES(STORES)
  ) u_bank (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (i_load),
      .i_load_seq (i_load_seq),
      .i_load_len (i_load_len),
      .i_load_mode(i_load_mode),
      .i_done     (i_done),
      .i_drain    (i_drain),
      .i_flush    (i_flush),
      .i_release  (i_release),
      .o_info     (info),
      .o_writable (writable),
      .o_readable (readable)
  );

  // Reset in the first cycle
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Previous cycle
  // Any input sequence is allowed here, including commands the bank must
  // ignore, such as a done while READY or a load while LOADING.
  assign state = info.state;
  assign released = u_bank.released_r;
  assign load_taken = i_load && !i_flush && (state == BANK_FREE || state == BANK_DRAINING);

  always_ff @(posedge i_clk) begin
    past_valid_r      <= i_rst_n;
    past_state_r      <= state;
    past_released_r   <= released;
    past_load_taken_r <= load_taken;
    past_done_r       <= i_done;
    past_flush_r      <= i_flush;
    past_release_r    <= i_release;
    past_info_r       <= info;
    past_load_seq_r   <= i_load_seq;
    past_load_len_r   <= i_load_len;
    past_load_mode_r  <= i_load_mode;
  end

  // Properties
  always_comb begin
    if (i_rst_n) begin
      p_free_released : assert (state != BANK_FREE || released == '1);
      p_writable_loading : assert (writable == '0 || state == BANK_LOADING);
      p_no_overwrite : assert ((writable & readable) == '0);
    end

    if (i_rst_n && past_valid_r) begin
      p_from_free :
      assert (past_state_r != BANK_FREE || state == BANK_FREE || state == BANK_LOADING);
      p_from_loading :
      assert (past_state_r != BANK_LOADING ||
          state == BANK_LOADING || state == BANK_READY || (state == BANK_FREE && past_flush_r));
      p_from_ready :
      assert (past_state_r != BANK_READY ||
          state == BANK_READY || state == BANK_DRAINING || (state == BANK_FREE && past_flush_r));
      p_from_draining : assert (past_state_r != BANK_DRAINING || state != BANK_READY);
      p_ready_after_done :
      assert (state != BANK_READY || past_state_r == BANK_READY ||
          (past_state_r == BANK_LOADING && past_done_r));
      p_ready_cleared :
      assert (state != BANK_READY || past_state_r == BANK_READY || released == '0);
      p_free_after_release :
      assert (!(past_state_r == BANK_DRAINING && state == BANK_FREE) ||
          past_flush_r || (past_released_r | past_release_r) == '1);
      p_release_set :
      assert (past_flush_r || (released & ~past_released_r & ~past_release_r) == '0);
      p_release_cleared :
      assert ((past_released_r & ~released) == '0 || (past_state_r == BANK_LOADING && past_done_r));
      p_info_load :
      assert (!past_load_taken_r || (info.seq == past_load_seq_r &&
          info.len == past_load_len_r && info.mode == past_load_mode_r));
      p_info_held :
      assert (past_load_taken_r || (info.seq == past_info_r.seq &&
          info.len == past_info_r.len && info.mode == past_info_r.mode));
    end
  end

endmodule
