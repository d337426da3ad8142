// R row stores of the channel state for level stages FIRST_STAGE to
// FIRST_STAGE+STAGES-1, one store per stage and one entry per (context, bank).
//
// Stage s reads real row NUM_LEVELS-1-s, whose only nonzero columns are the s
// above the diagonal, so its store keeps those and the diagonal terms and
// reads back zeros for the rest. Every store is a one-port RAM whose reads
// take the port, and jmd_chst_control strobes a store's write only in a cycle
// without a read of it.
module jmd_chst_row_store
  import jmd_pkg::*;
#(
    parameter int FIRST_STAGE = 0,
    parameter int STAGES = NUM_LEVELS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic   [STAGES-1:0] i_wr,
    input logic   [ CTX_W-1:0] i_wr_ctx,
    input logic                i_wr_bank,
    input r_row_t              i_wr_data,

    input  logic   [STAGES-1:0] i_row_rd,
    input  logic   [ CTX_W-1:0] i_row_rd_ctx [STAGES],
    input  logic   [STAGES-1:0] i_row_rd_bank,
    output r_row_t              o_row_rd_data[STAGES]
);

  localparam int ROW_ADDR_W = CTX_W + 1;

  if (FIRST_STAGE < 0 || STAGES < 1 || FIRST_STAGE + STAGES > NUM_LEVELS) begin : g_bad_stages
    $error("jmd_chst_row_store stages must lie in 0 to NUM_LEVELS-1");
  end

  for (genvar s = 0; s < STAGES; s++) begin : g_row
    localparam int STAGE = FIRST_STAGE + s;
    localparam int ROW = NUM_LEVELS - 1 - STAGE;
    localparam int ENTRY_W = STAGE * R_W + R_W + R2_W;

    logic [ENTRY_W-1:0] wr_entry;
    logic [ENTRY_W-1:0] rd_entry;

    jmd_ram_sp #(
        .DEPTH(NUM_CTX * 2),
        .WIDTH(ENTRY_W)
    ) u_row_ram (
        .i_clk(i_clk),
        .i_en(i_row_rd[s] || i_wr[s]),
        .i_we(!i_row_rd[s]),
        .i_addr (i_row_rd[s] ? ROW_ADDR_W'({i_row_rd_ctx[s], i_row_rd_bank[s]}) :
                               ROW_ADDR_W'({i_wr_ctx, i_wr_bank})),
        .i_wdata(wr_entry),
        .o_rdata(rd_entry)
    );

    if (STAGE > 0) begin : g_upper
      logic unused_lower;

      assign wr_entry = {i_wr_data.u[NUM_LEVELS-1:ROW+1], i_wr_data.rd, i_wr_data.rd2};
      assign unused_lower = ^i_wr_data.u[ROW:0];

      always_comb begin
        o_row_rd_data[s] = '0;
        o_row_rd_data[s].u[NUM_LEVELS-1:ROW+1] = rd_entry[ENTRY_W-1:R_W+R2_W];
        o_row_rd_data[s].rd = rd_entry[R_W+R2_W-1:R2_W];
        o_row_rd_data[s].rd2 = rd_entry[R2_W-1:0];
      end
    end else begin : g_top
      logic unused_row;

      assign wr_entry   = {i_wr_data.rd, i_wr_data.rd2};
      assign unused_row = ^i_wr_data.u;

      always_comb begin
        o_row_rd_data[s] = '0;
        o_row_rd_data[s].rd = rd_entry[R_W+R2_W-1:R2_W];
        o_row_rd_data[s].rd2 = rd_entry[R2_W-1:0];
      end
    end
  end

`ifndef SYNTHESIS
  a_no_write_under_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wr & i_row_rd) == '0);
`endif

endmodule
