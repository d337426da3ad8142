// Double-buffered channel state of every context.
//
// There is one store per reader: Q^H for jmd_rot, one R row store per level
// stage and the soft-output store for jmd_soft, each with an entry per
// (context, bank). Every store is a one-port RAM, so a read always takes the
// port and a jmd_sqrd write waits for a cycle in which its store is idle. The
// bank state machines in jmd_chst_bank track which stores the old block still
// needs, and a write is also held until its store has been released.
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
  localparam int QH_ADDR_W = CTX_W + 2;
  localparam int ROW_ADDR_W = CTX_W + 1;
  localparam int ROW_W = $bits(r_row_t);
  localparam int SOFT_W = $bits(soft_par_t);

  logic      [STORES-1:0] store_rd;
  logic      [STORES-1:0] store_last;
  logic      [ CTX_W-1:0] store_rd_ctx   [ STORES];
  logic      [STORES-1:0] store_rd_bank;
  logic      [STORES-1:0] writable       [NUM_CTX] [2];
  logic      [STORES-1:0] readable       [NUM_CTX] [2];
  logic                   wr_store_valid;
  logic      [STORES-1:0] wr_target;
  logic                   wr_take;
  logic      [STORES-1:0] store_wr;
  r_row_t                 wr_row;
  soft_par_t              wr_soft;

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
  assign store_wr = wr_take ? wr_target : '0;
  assign wr_row = ROW_W'(i_wr_data);
  assign wr_soft = SOFT_W'(i_wr_data);

  // Q^H store, entry address {ctx, bank, half}
  jmd_ram_sp #(
      .DEPTH(NUM_CTX * 4),
      .WIDTH(QH_HALF_W)
  ) u_qh_ram (
      .i_clk(i_clk),
      .i_en(i_qh_rd || store_wr[STORE_QH]),
      .i_we(!i_qh_rd),
      .i_addr (i_qh_rd ? QH_ADDR_W'({i_qh_rd_ctx, i_qh_rd_bank, i_qh_rd_half}) :
                         QH_ADDR_W'({i_wr_ctx, i_wr_bank, i_wr_half})),
      .i_wdata(i_wr_data),
      .o_rdata(o_qh_rd_data)
  );

  // Row stores
  // Stage s holds real row NUM_LEVELS-1-s, whose only nonzero columns are the
  // s above the diagonal, so we keep those and the diagonal terms.
  for (genvar s = 0; s < NUM_LEVELS; s++) begin : g_row
    localparam int ROW = NUM_LEVELS - 1 - s;
    localparam int ENTRY_W = s * R_W + R_W + R2_W;

    logic [ENTRY_W-1:0] wr_entry;
    logic [ENTRY_W-1:0] rd_entry;

    jmd_ram_sp #(
        .DEPTH(NUM_CTX * 2),
        .WIDTH(ENTRY_W)
    ) u_row_ram (
        .i_clk(i_clk),
        .i_en(i_row_rd[s] || store_wr[1+s]),
        .i_we(!i_row_rd[s]),
        .i_addr (i_row_rd[s] ? ROW_ADDR_W'({i_row_rd_ctx[s], i_row_rd_bank[s]}) :
                               ROW_ADDR_W'({i_wr_ctx, i_wr_bank})),
        .i_wdata(wr_entry),
        .o_rdata(rd_entry)
    );

    if (s > 0) begin : g_upper
      logic unused_lower;

      assign wr_entry = {wr_row.u[NUM_LEVELS-1:ROW+1], wr_row.rd, wr_row.rd2};
      assign unused_lower = ^wr_row.u[ROW:0];

      always_comb begin
        o_row_rd_data[s] = '0;
        o_row_rd_data[s].u[NUM_LEVELS-1:ROW+1] = rd_entry[ENTRY_W-1:R_W+R2_W];
        o_row_rd_data[s].rd = rd_entry[R_W+R2_W-1:R2_W];
        o_row_rd_data[s].rd2 = rd_entry[R2_W-1:0];
      end
    end else begin : g_top
      logic unused_row;

      assign wr_entry   = {wr_row.rd, wr_row.rd2};
      assign unused_row = ^wr_row.u;

      always_comb begin
        o_row_rd_data[s] = '0;
        o_row_rd_data[s].rd = rd_entry[R_W+R2_W-1:R2_W];
        o_row_rd_data[s].rd2 = rd_entry[R2_W-1:0];
      end
    end
  end

  // Soft-output store
  jmd_ram_sp #(
      .DEPTH(NUM_CTX * 2),
      .WIDTH(SOFT_W)
  ) u_soft_ram (
      .i_clk(i_clk),
      .i_en(i_soft_rd || store_wr[STORE_SOFT]),
      .i_we(!i_soft_rd),
      .i_addr (i_soft_rd ? ROW_ADDR_W'({i_soft_rd_ctx, i_soft_rd_bank}) :
                           ROW_ADDR_W'({i_wr_ctx, i_wr_bank})),
      .i_wdata(wr_soft),
      .o_rdata(o_soft_rd_data)
  );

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (store_wr & store_rd) == '0);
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
`endif

endmodule
