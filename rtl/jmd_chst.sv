// Double-buffered channel state of every context.
//
// There is one store per reader: Q^H for jmd_rot, one R row store per level
// stage and the soft-output store for jmd_soft, each with an entry per
// (context, bank). Every store is a one-port RAM, so a read always takes the
// port and a jmd_sqrd write waits for a cycle in which its store is idle.
// jmd_chst_control holds the bank state machines and decides which store a
// write enters, and the three store modules hold the RAMs.
module jmd_chst
  import jmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Write-back from jmd_sqrd
    input  logic                 i_wr_valid,
    output logic                 o_wr_ready,
    input  logic [    LVL_W+1:0] i_wr_store,
    input  logic [    CTX_W-1:0] i_wr_ctx,
    input  logic                 i_wr_bank,
    input  logic                 i_wr_half,
    input  logic [QH_HALF_W-1:0] i_wr_data,
    input  logic                 i_done,
    input  logic [    CTX_W-1:0] i_done_ctx,
    input  logic                 i_done_bank,

    // Bank control from jmd_sched and jmd_ctx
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

    // Q^H store
    input  logic                 i_qh_rd,
    input  logic [    CTX_W-1:0] i_qh_rd_ctx,
    input  logic                 i_qh_rd_bank,
    input  logic                 i_qh_rd_half,
    input  logic                 i_qh_rd_last,
    output logic [QH_HALF_W-1:0] o_qh_rd_data,

    // Row stores
    input  logic   [NUM_LEVELS-1:0] i_row_rd,
    input  logic   [     CTX_W-1:0] i_row_rd_ctx [NUM_LEVELS],
    input  logic   [NUM_LEVELS-1:0] i_row_rd_bank,
    input  logic   [NUM_LEVELS-1:0] i_row_rd_last,
    output r_row_t                  o_row_rd_data[NUM_LEVELS],

    // Soft-output store
    input  logic                  i_soft_rd,
    input  logic      [CTX_W-1:0] i_soft_rd_ctx,
    input  logic                  i_soft_rd_bank,
    input  logic                  i_soft_rd_last,
    output soft_par_t             o_soft_rd_data
);

  localparam int STORES = NUM_LEVELS + 2;
  localparam int LOWER_STAGES = NUM_LEVELS / 2;
  localparam int ROW_W = $bits(r_row_t);
  localparam int SOFT_W = $bits(soft_par_t);

  logic [STORES-1:0] store_wr;

  // Bank control and write arbitration
  jmd_chst_control u_control (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_valid    (i_wr_valid),
      .o_wr_ready    (o_wr_ready),
      .i_wr_store    (i_wr_store),
      .i_wr_ctx      (i_wr_ctx),
      .i_wr_bank     (i_wr_bank),
      .i_done        (i_done),
      .i_done_ctx    (i_done_ctx),
      .i_done_bank   (i_done_bank),
      .o_store_wr    (store_wr),
      .i_load        (i_load),
      .i_load_ctx    (i_load_ctx),
      .i_load_bank   (i_load_bank),
      .i_load_seq    (i_load_seq),
      .i_load_len    (i_load_len),
      .i_load_mode   (i_load_mode),
      .i_drain       (i_drain),
      .i_drain_ctx   (i_drain_ctx),
      .i_drain_bank  (i_drain_bank),
      .i_ctx_flush   (i_ctx_flush),
      .o_bank_info   (o_bank_info),
      .i_qh_rd       (i_qh_rd),
      .i_qh_rd_ctx   (i_qh_rd_ctx),
      .i_qh_rd_bank  (i_qh_rd_bank),
      .i_qh_rd_half  (i_qh_rd_half),
      .i_qh_rd_last  (i_qh_rd_last),
      .i_row_rd      (i_row_rd),
      .i_row_rd_ctx  (i_row_rd_ctx),
      .i_row_rd_bank (i_row_rd_bank),
      .i_row_rd_last (i_row_rd_last),
      .i_soft_rd     (i_soft_rd),
      .i_soft_rd_ctx (i_soft_rd_ctx),
      .i_soft_rd_bank(i_soft_rd_bank),
      .i_soft_rd_last(i_soft_rd_last)
  );

  // Q^H store
  jmd_chst_qh_store u_qh_store (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr        (store_wr[STORE_QH]),
      .i_wr_ctx    (i_wr_ctx),
      .i_wr_bank   (i_wr_bank),
      .i_wr_half   (i_wr_half),
      .i_wr_data   (i_wr_data),
      .i_qh_rd     (i_qh_rd),
      .i_qh_rd_ctx (i_qh_rd_ctx),
      .i_qh_rd_bank(i_qh_rd_bank),
      .i_qh_rd_half(i_qh_rd_half),
      .o_qh_rd_data(o_qh_rd_data)
  );

  // Row stores, split in two so that each half lays out alone
  jmd_chst_row_store #(
      .FIRST_STAGE(0),
      .STAGES     (LOWER_STAGES)
  ) u_row_lower (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr         (store_wr[LOWER_STAGES:1]),
      .i_wr_ctx     (i_wr_ctx),
      .i_wr_bank    (i_wr_bank),
      .i_wr_data    (i_wr_data[ROW_W-1:0]),
      .i_row_rd     (i_row_rd[LOWER_STAGES-1:0]),
      .i_row_rd_ctx (i_row_rd_ctx[0:LOWER_STAGES-1]),
      .i_row_rd_bank(i_row_rd_bank[LOWER_STAGES-1:0]),
      .o_row_rd_data(o_row_rd_data[0:LOWER_STAGES-1])
  );

  jmd_chst_row_store #(
      .FIRST_STAGE(LOWER_STAGES),
      .STAGES     (NUM_LEVELS - LOWER_STAGES)
  ) u_row_upper (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr         (store_wr[NUM_LEVELS:LOWER_STAGES+1]),
      .i_wr_ctx     (i_wr_ctx),
      .i_wr_bank    (i_wr_bank),
      .i_wr_data    (i_wr_data[ROW_W-1:0]),
      .i_row_rd     (i_row_rd[NUM_LEVELS-1:LOWER_STAGES]),
      .i_row_rd_ctx (i_row_rd_ctx[LOWER_STAGES:NUM_LEVELS-1]),
      .i_row_rd_bank(i_row_rd_bank[NUM_LEVELS-1:LOWER_STAGES]),
      .o_row_rd_data(o_row_rd_data[LOWER_STAGES:NUM_LEVELS-1])
  );

  // Soft-output store
  jmd_chst_soft_store u_soft_store (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr          (store_wr[STORE_SOFT]),
      .i_wr_ctx      (i_wr_ctx),
      .i_wr_bank     (i_wr_bank),
      .i_wr_data     (i_wr_data[SOFT_W-1:0]),
      .i_soft_rd     (i_soft_rd),
      .i_soft_rd_ctx (i_soft_rd_ctx),
      .i_soft_rd_bank(i_soft_rd_bank),
      .o_soft_rd_data(o_soft_rd_data)
  );

endmodule
