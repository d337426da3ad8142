// Soft-output parameter store of the channel state, one entry per
// (context, bank).
//
// The store is one one-port RAM read by jmd_soft and written by jmd_sqrd
// through jmd_chst_control. A read always takes the port, and the control
// strobes i_wr only in a cycle without a read.
module jmd_chst_soft_store
  import jmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_wr,
    input logic      [CTX_W-1:0] i_wr_ctx,
    input logic                  i_wr_bank,
    input soft_par_t             i_wr_data,

    input  logic                  i_soft_rd,
    input  logic      [CTX_W-1:0] i_soft_rd_ctx,
    input  logic                  i_soft_rd_bank,
    output soft_par_t             o_soft_rd_data
);

  localparam int ROW_ADDR_W = CTX_W + 1;
  jmd_ram_sp #(
      .DEPTH(NUM_CTX * 2),
      .WIDTH($bits(soft_par_t))
  ) u_soft_ram (
      .i_clk(i_clk),
      .i_en(i_soft_rd || i_wr),
      .i_we(!i_soft_rd),
      .i_addr (i_soft_rd ? ROW_ADDR_W'({i_soft_rd_ctx, i_soft_rd_bank}) :
                           ROW_ADDR_W'({i_wr_ctx, i_wr_bank})),
      .i_wdata(i_wr_data),
      .o_rdata(o_soft_rd_data)
  );

`ifndef SYNTHESIS
  a_no_write_under_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr |-> !i_soft_rd);
`endif

endmodule
