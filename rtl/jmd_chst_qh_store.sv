// Q^H store of the channel state, one entry per (context, bank, half).
//
// The store is one one-port RAM, read by jmd_rot and written by jmd_sqrd
// through jmd_chst_control. A read always takes the port, and the control
// strobes i_wr only in a cycle without a read. Read data holds until the next
// read, which jmd_rot relies on to use half 1 for three cycles.
module jmd_chst_qh_store
  import jmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_wr,
    input logic [    CTX_W-1:0] i_wr_ctx,
    input logic                 i_wr_bank,
    input logic                 i_wr_half,
    input logic [QH_HALF_W-1:0] i_wr_data,

    input  logic                 i_qh_rd,
    input  logic [    CTX_W-1:0] i_qh_rd_ctx,
    input  logic                 i_qh_rd_bank,
    input  logic                 i_qh_rd_half,
    output logic [QH_HALF_W-1:0] o_qh_rd_data
);

  localparam int QH_ADDR_W = CTX_W + 2;

  // Entry address {ctx, bank, half}
  jmd_ram_sp #(
      .DEPTH(NUM_CTX * 4),
      .WIDTH(QH_HALF_W)
  ) u_qh_ram (
      .i_clk(i_clk),
      .i_en(i_qh_rd || i_wr),
      .i_we(!i_qh_rd),
      .i_addr (i_qh_rd ? QH_ADDR_W'({i_qh_rd_ctx, i_qh_rd_bank, i_qh_rd_half}) :
                         QH_ADDR_W'({i_wr_ctx, i_wr_bank, i_wr_half})),
      .i_wdata(i_wr_data),
      .o_rdata(o_qh_rd_data)
  );

`ifndef SYNTHESIS
  a_no_write_under_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr |-> !i_qh_rd);
`endif

endmodule
