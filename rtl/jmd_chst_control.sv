// Bank control of the channel-state stores.
//
// We gather the read requests of every store, hand each store's last read to
// the jmd_chst_bank of its (context, bank) as a release, and decide which
// store a jmd_sqrd write may enter. A write is taken only into a LOADING bank,
// into a store that the old block has released and that no reader uses in
// that cycle, so o_store_wr carries exactly one write strobe or none.
module jmd_chst_control
  import jmd_pkg::*;
#(
    localparam int STORES = NUM_LEVELS + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write-back from jmd_sqrd
    input  logic              i_wr_valid,
    output logic              o_wr_ready,
    input  logic [ LVL_W+1:0] i_wr_store,
    input  logic [ CTX_W-1:0] i_wr_ctx,
    input  logic              i_wr_bank,
    input  logic              i_done,
    input  logic [ CTX_W-1:0] i_done_ctx,
    input  logic              i_done_bank,
    output logic [STORES-1:0] o_store_wr,

    // Bank commands from jmd_sched and jmd_ctx
    input  logic                       i_load,
    input  logic       [    CTX_W-1:0] i_load_ctx,
    input  logic                       i_load_bank,
    input  logic       [    SEQ_W-1:0] i_load_seq,
    input  logic       [BLK_LEN_W-1:0] i_load_len,
    input  mode_t                      i_load_mode,
    input  logic                       i_drain,
    input  logic       [    CTX_W-1:0] i_drain_ctx,
    input  logic                       i_drain_bank,
    input  logic       [  NUM_CTX-1:0] i_ctx_flush,
    output bank_info_t                 o_bank_info [NUM_CTX][2],

    // Reads of every store
    input logic                  i_qh_rd,
    input logic [     CTX_W-1:0] i_qh_rd_ctx,
    input logic                  i_qh_rd_bank,
    input logic                  i_qh_rd_half,
    input logic                  i_qh_rd_last,
    input logic [NUM_LEVELS-1:0] i_row_rd,
    input logic [     CTX_W-1:0] i_row_rd_ctx  [NUM_LEVELS],
    input logic [NUM_LEVELS-1:0] i_row_rd_bank,
    input logic [NUM_LEVELS-1:0] i_row_rd_last,
    input logic                  i_soft_rd,
    input logic [     CTX_W-1:0] i_soft_rd_ctx,
    input logic                  i_soft_rd_bank,
    input logic                  i_soft_rd_last
);

  logic [STORES-1:0] store_rd;
  logic [STORES-1:0] store_last;
  logic [ CTX_W-1:0] store_rd_ctx   [ STORES];
  logic [STORES-1:0] store_rd_bank;
  logic [STORES-1:0] writable       [NUM_CTX] [2];
  logic [STORES-1:0] readable       [NUM_CTX] [2];
  logic              wr_store_valid;
  logic [STORES-1:0] wr_target;
  logic              wr_take;

  // Read requests per store
  // A Q^H store release waits for the read of half 1, the last of the vector.
  always_comb begin
    store_rd[STORE_QH] = i_qh_rd;
    store_last[STORE_QH] = i_qh_rd && i_qh_rd_last && i_qh_rd_half;
    store_rd_ctx[STORE_QH] = i_qh_rd_ctx;
    store_rd_bank[STORE_QH] = i_qh_rd_bank;
    for (int s = 0; s < NUM_LEVELS; s++) begin
      store_rd[1+s] = i_row_rd[s];
      store_last[1+s] = i_row_rd[s] && i_row_rd_last[s];
      store_rd_ctx[1+s] = i_row_rd_ctx[s];
      store_rd_bank[1+s] = i_row_rd_bank[s];
    end
    store_rd[STORE_SOFT] = i_soft_rd;
    store_last[STORE_SOFT] = i_soft_rd && i_soft_rd_last;
    store_rd_ctx[STORE_SOFT] = i_soft_rd_ctx;
    store_rd_bank[STORE_SOFT] = i_soft_rd_bank;
  end

  // Bank state machines
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    for (genvar b = 0; b < 2; b++) begin : g_bank
      logic [STORES-1:0] release_hit;

      always_comb begin
        for (int s = 0; s < STORES; s++) begin
          release_hit[s] = store_last[s] && store_rd_ctx[s] == CTX_W'(c) &&
              store_rd_bank[s] == 1'(b);
        end
      end

      jmd_chst_bank #(
          .STORES(STORES)
      ) u_bank (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_load     (i_load && i_load_ctx == CTX_W'(c) && i_load_bank == 1'(b)),
          .i_load_seq (i_load_seq),
          .i_load_len (i_load_len),
          .i_load_mode(i_load_mode),
          .i_done     (i_done && i_done_ctx == CTX_W'(c) && i_done_bank == 1'(b)),
          .i_drain    (i_drain && i_drain_ctx == CTX_W'(c) && i_drain_bank == 1'(b)),
          .i_flush    (i_ctx_flush[c]),
          .i_release  (release_hit),
          .o_info     (o_bank_info[c][b]),
          .o_writable (writable[c][b]),
          .o_readable (readable[c][b])
      );
    end
  end

  // Write arbitration
  always_comb begin
    wr_store_valid = 32'(i_wr_store) < STORES;
    wr_target = '0;
    for (int s = 0; s < STORES; s++) begin
      wr_target[s] = i_wr_store == (LVL_W + 2)'(s);
    end
  end

  assign o_wr_ready = wr_store_valid && (wr_target & store_rd) == '0 &&
      (wr_target & writable[i_wr_ctx][i_wr_bank]) != '0;
  assign wr_take = i_wr_valid && o_wr_ready;
  assign o_store_wr = wr_take ? wr_target : '0;

`ifndef SYNTHESIS
  logic [STORES-1:0] rd_hist_r[3];
  logic [STORES-1:0] store_readable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_hist_r <= '{default: '0};
    end else begin
      rd_hist_r[0] <= store_rd;
      rd_hist_r[1] <= rd_hist_r[0];
      rd_hist_r[2] <= rd_hist_r[1];
    end
  end

  always_comb begin
    for (int s = 0; s < STORES; s++) begin
      store_readable[s] = readable[store_rd_ctx[s]][store_rd_bank[s]][s];
    end
  end

  a_no_write_under_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_store_wr & store_rd) == '0);
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_store_wr));
  a_write_store_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> wr_store_valid);
  a_write_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> o_bank_info[i_wr_ctx][i_wr_bank].state == BANK_LOADING);
  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (store_rd & ~store_readable) == '0);
  a_qh_last_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qh_rd && i_qh_rd_last |-> i_qh_rd_half);
  a_qh_two_per_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qh_rd |-> 2'(rd_hist_r[0][STORE_QH]) + 2'(rd_hist_r[1][STORE_QH]) +
          2'(rd_hist_r[2][STORE_QH]) < 2'd2);
  a_one_read_per_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (store_rd & (rd_hist_r[0] | rd_hist_r[1] | rd_hist_r[2]) &
          ~STORES'(1 << STORE_QH)) == '0);

  // Done after the last Q^H write has landed
  // jmd_chst_qh_store lands a write up to three cycles after it is taken, so
  // a done within that time would make the bank READY over a stale entry.
  // jmd_sqrd writes every row store and the soft store after Q^H, which keeps
  // done well clear of it.
  logic           qh_wr;
  logic [CTX_W:0] qh_wr_slot;
  logic [CTX_W:0] done_slot;
  logic [    1:0] qh_wr_hist_r;
  logic [CTX_W:0] qh_wr_slot_hist_r[2];

  assign qh_wr      = o_store_wr[STORE_QH];
  assign qh_wr_slot = {i_wr_ctx, i_wr_bank};
  assign done_slot  = {i_done_ctx, i_done_bank};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qh_wr_hist_r <= '0;
    end else begin
      qh_wr_hist_r <= {qh_wr_hist_r[0], qh_wr};
    end
    qh_wr_slot_hist_r[0] <= qh_wr_slot;
    qh_wr_slot_hist_r[1] <= qh_wr_slot_hist_r[0];
  end

  a_done_after_qh_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done |-> !(qh_wr && qh_wr_slot == done_slot) &&
          !(qh_wr_hist_r[0] && qh_wr_slot_hist_r[0] == done_slot) &&
          !(qh_wr_hist_r[1] && qh_wr_slot_hist_r[1] == done_slot));
`endif

endmodule
