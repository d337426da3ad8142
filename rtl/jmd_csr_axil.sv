// AXI4-Lite slave handshake for the register file.
//
// Write address and data are each held in a register until both are present,
// then the write is performed in one cycle and answered on B. A read address is
// held for one cycle while the register file selects the data, which is answered
// on R in the next cycle. A read and a write accepted in the same cycle both
// reach the register file in the following cycle, so the read returns the value
// from before the write. Every response is OKAY.
module jmd_csr_axil
  import jmd_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    // AXI4-Lite
    input  logic               i_s_awvalid,
    output logic               o_s_awready,
    input  logic [AXIL_AW-1:0] i_s_awaddr,
    input  logic               i_s_wvalid,
    output logic               o_s_wready,
    input  logic [AXIL_DW-1:0] i_s_wdata,
    input  logic [        3:0] i_s_wstrb,
    output logic               o_s_bvalid,
    input  logic               i_s_bready,
    output logic [        1:0] o_s_bresp,
    input  logic               i_s_arvalid,
    output logic               o_s_arready,
    input  logic [AXIL_AW-1:0] i_s_araddr,
    output logic               o_s_rvalid,
    input  logic               i_s_rready,
    output logic [AXIL_DW-1:0] o_s_rdata,
    output logic [        1:0] o_s_rresp,
    // register file
    output logic               o_wr_valid,
    output logic [AXIL_AW-1:0] o_wr_addr,
    output logic [AXIL_DW-1:0] o_wr_data,
    output logic [AXIL_AW-1:0] o_rd_addr,
    input  logic [AXIL_DW-1:0] i_rd_data
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [3:0] STRB_ALL = 4'hF;

  logic               aw_held_r;
  logic [AXIL_AW-1:0] aw_addr_r;
  logic               w_held_r;
  logic [AXIL_DW-1:0] w_data_r;
  logic               w_full_r;
  logic               b_valid_r;
  logic               wr_fire;
  logic               rd_held_r;
  logic [AXIL_AW-1:0] rd_addr_r;
  logic               r_valid_r;
  logic [AXIL_DW-1:0] r_data_r;

  // Write
  // Readies and valids are gated by the reset, so they are low from the first
  // cycle of reset rather than from its first clock edge.
  assign o_s_awready = i_rst_n && !aw_held_r;
  assign o_s_wready = i_rst_n && !w_held_r;
  assign wr_fire = aw_held_r && w_held_r && !b_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      b_valid_r <= 1'b0;
    end else begin
      if (i_s_awvalid && o_s_awready) begin
        aw_held_r <= 1'b1;
      end else if (wr_fire) begin
        aw_held_r <= 1'b0;
      end
      if (i_s_wvalid && o_s_wready) begin
        w_held_r <= 1'b1;
      end else if (wr_fire) begin
        w_held_r <= 1'b0;
      end
      if (wr_fire) begin
        b_valid_r <= 1'b1;
      end else if (i_s_bready) begin
        b_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s_awvalid && o_s_awready) begin
      aw_addr_r <= i_s_awaddr;
    end
    if (i_s_wvalid && o_s_wready) begin
      w_data_r <= i_s_wdata;
      w_full_r <= i_s_wstrb == STRB_ALL;
    end
  end

  // A write with partial strobes is answered but not performed
  assign o_wr_valid  = wr_fire && w_full_r;
  assign o_wr_addr   = aw_addr_r;
  assign o_wr_data   = w_data_r;
  assign o_s_bvalid  = i_rst_n && b_valid_r;
  assign o_s_bresp   = RESP_OKAY;

  // Read
  assign o_s_arready = i_rst_n && !rd_held_r && !r_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_held_r <= 1'b0;
      r_valid_r <= 1'b0;
    end else begin
      rd_held_r <= i_s_arvalid && o_s_arready;
      if (rd_held_r) begin
        r_valid_r <= 1'b1;
      end else if (i_s_rready) begin
        r_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s_arvalid && o_s_arready) begin
      rd_addr_r <= i_s_araddr;
    end
    if (rd_held_r) begin
      r_data_r <= i_rd_data;
    end
  end

  assign o_rd_addr  = rd_addr_r;
  assign o_s_rvalid = i_rst_n && r_valid_r;
  assign o_s_rdata  = r_data_r;
  assign o_s_rresp  = RESP_OKAY;

`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_bvalid && !i_s_bready |=> o_s_bvalid && $stable(
      o_s_bresp
  ));
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_rvalid && !i_s_rready |=> o_s_rvalid && $stable(
      {o_s_rdata, o_s_rresp}
  ));
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_fire |-> !o_s_bvalid);
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_held_r |-> !o_s_rvalid);
`endif

endmodule
