// Q^H store of the channel state, one entry per (context, bank, half).
//
// The store is one one-port RAM, read by jmd_rot and written by jmd_sqrd
// through jmd_chst_control, which strobes i_wr only in a cycle without a read.
// A taken write waits in a register and reaches the RAM in the next cycle
// without a read, one to three cycles after i_wr, since reads come in pairs.
// The write data reaches the macros from a falling-edge copy of that register.
// Read data holds until the next read, which jmd_rot relies on to use half 1
// for three cycles.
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

  logic [QH_ADDR_W-1:0] rd_addr;
  logic                 wr_valid_r;
  logic [QH_ADDR_W-1:0] wr_addr_r;
  logic [QH_HALF_W-1:0] wr_data_r;
  logic [QH_HALF_W-1:0] wr_data_fall_r;

  assign rd_addr = {i_qh_rd_ctx, i_qh_rd_bank, i_qh_rd_half};

  // Write register
  // A write is taken only in a cycle without a read, which is also a cycle in
  // which the waiting one lands, so the register is never overwritten.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else if (i_wr) begin
      wr_valid_r <= 1'b1;
    end else if (!i_qh_rd) begin
      wr_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr) begin
      wr_addr_r <= {i_wr_ctx, i_wr_bank, i_wr_half};
      wr_data_r <= i_wr_data;
    end
  end

  // Falling-edge write data
  // The macros' clock pins sit about 20 ps behind the flip-flops in the clock
  // tree, and a flip-flop on the same edge driving a data pin directly misses
  // the macro's 50 ps hold at BC. Hold buffers on hundreds of bits exceed the
  // resizer's limit, so the data is copied on the falling edge instead and
  // meets the macro half a period before and after its edge. wr_data_r only
  // changes on the edge that takes i_wr, so the copy in a write cycle is the
  // data of that write.
  always_ff @(negedge i_clk) begin
    wr_data_fall_r <= wr_data_r;
  end

  // Entry address {ctx, bank, half}
  jmd_ram_sp #(
      .DEPTH(NUM_CTX * 4),
      .WIDTH(QH_HALF_W)
  ) u_qh_ram (
      .i_clk  (i_clk),
      .i_en   (i_qh_rd || wr_valid_r),
      .i_we   (!i_qh_rd),
      .i_addr (i_qh_rd ? rd_addr : wr_addr_r),
      .i_wdata(wr_data_fall_r),
      .o_rdata(o_qh_rd_data)
  );

`ifndef SYNTHESIS
  logic       wr_waits;
  logic [1:0] waited_r;

  assign wr_waits = wr_valid_r && i_qh_rd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !wr_waits) begin
      waited_r <= '0;
    end else begin
      waited_r <= waited_r + 1'b1;
    end
  end

  a_no_write_under_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr |-> !i_qh_rd);

  // The register gives reads no bypass. Writes enter only a released store of
  // a LOADING bank, and the bank becomes READY only after they have landed,
  // so no read meets the (context, bank) of a waiting write.
  a_no_read_of_waiting_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_waits |-> rd_addr[QH_ADDR_W-1:1] != wr_addr_r[QH_ADDR_W-1:1]);
  a_write_waits_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_waits |-> waited_r < 2'd2);
`endif

endmodule
