// jmd_chst_bank under random commands, checked by bank_sva
module tb_formal_bank
  import jmd_pkg::*;
#(
    parameter int STORES = 3
) (
    input  logic i_clk,
    output int   o_ready,
    output int   o_freed,
    output int   o_reloaded
);

  logic                        rst_n;
  logic                        load;
  logic        [    SEQ_W-1:0] load_seq;
  logic        [BLK_LEN_W-1:0] load_len;
  mode_t                       load_mode;
  logic                        done;
  logic                        drain;
  logic                        flush;
  logic        [   STORES-1:0] release_stores;
  bank_info_t                  info;
  logic        [   STORES-1:0] writable;
  logic        [   STORES-1:0] readable;
  bank_state_e                 last_state_r;
  logic        [         11:0] roll_r;
  logic        [   STORES-1:0] release_roll_r;

  tb_formal_reset u_reset (
      .i_clk  (i_clk),
      .o_rst_n(rst_n)
  );

  jmd_chst_bank #(
      .STORES(STORES)
  ) u_bank (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_load     (load),
      .i_load_seq (load_seq),
      .i_load_len (load_len),
      .i_load_mode(load_mode),
      .i_done     (done),
      .i_drain    (drain),
      .i_flush    (flush),
      .i_release  (release_stores),
      .o_info     (info),
      .o_writable (writable),
      .o_readable (readable)
  );

  bank_sva #(
      .STORES(STORES)
  ) u_sva (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_load     (load),
      .i_load_seq (load_seq),
      .i_load_len (load_len),
      .i_load_mode(load_mode),
      .i_done     (done),
      .i_flush    (flush),
      .i_release  (release_stores),
      .i_info     (info),
      .i_writable (writable),
      .i_readable (readable),
      .i_released (u_bank.released_r)
  );

  // Stimulus
  // The bank's own assertions describe how jmd_chst drives it, so the
  // commands follow them here. The formal proof has no such limit.
  always_comb begin
    load = rst_n && (info.state == BANK_FREE || info.state == BANK_DRAINING) && roll_r[1:0] == '0;
    done = rst_n && info.state == BANK_LOADING && &u_bank.released_r && roll_r[3:2] == '0;
    drain = rst_n && info.state == BANK_READY && roll_r[5:4] == '0;
    flush = rst_n && !load && !done && !drain && roll_r[11:6] == '0;
    release_stores = readable & release_roll_r;
  end

  always @(posedge i_clk) begin
    roll_r         <= 12'($urandom);
    release_roll_r <= STORES'($urandom);
    load_seq       <= SEQ_W'($urandom);
    load_len       <= BLK_LEN_W'($urandom);
    load_mode      <= mode_t'($urandom);
    last_state_r   <= info.state;
  end

  initial begin
    o_ready    = 0;
    o_freed    = 0;
    o_reloaded = 0;
  end

  // Coverage of the checks
  always @(posedge i_clk) begin
    if (rst_n && last_state_r == BANK_LOADING && info.state == BANK_READY) begin
      o_ready <= o_ready + 1;
    end
    if (rst_n && last_state_r == BANK_DRAINING && info.state == BANK_FREE) begin
      o_freed <= o_freed + 1;
    end
    if (rst_n && last_state_r == BANK_DRAINING && info.state == BANK_LOADING) begin
      o_reloaded <= o_reloaded + 1;
    end
  end

endmodule
