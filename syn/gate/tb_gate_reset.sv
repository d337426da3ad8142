// Reset check of the synthesized netlist started from X
`timescale 1ns / 10ps

module tb_gate_reset;
  import jmd_pkg::*;

  localparam int RESET_CYCLES = 16;
  localparam int IDLE_CYCLES = 2000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  // Idle inputs
  logic                    i_smp_tvalid = 1'b0;
  logic [  SMP_DATA_W-1:0] i_smp_tdata = '0;
  logic [       CTX_W-1:0] i_smp_tdest = '0;
  logic [             1:0] i_smp_tuser = '0;
  logic                    i_smp_tlast = 1'b0;
  logic                    i_m_arready = 1'b1;
  logic                    i_m_rvalid = 1'b0;
  logic [      AXI_DW-1:0] i_m_rdata = '0;
  logic [     AXI_IDW-1:0] i_m_rid = '0;
  logic [             1:0] i_m_rresp = '0;
  logic                    i_m_rlast = 1'b0;
  logic                    i_llr_tready = 1'b1;
  logic                    i_lcr_valid = 1'b0;
  logic [       CTX_W-1:0] i_lcr_ctx = '0;
  logic [    CREDIT_W-1:0] i_lcr_count = '0;
  logic                    i_s_awvalid = 1'b0;
  logic [     AXIL_AW-1:0] i_s_awaddr = '0;
  logic                    i_s_wvalid = 1'b0;
  logic [     AXIL_DW-1:0] i_s_wdata = '0;
  logic [             3:0] i_s_wstrb = '0;
  logic                    i_s_bready = 1'b1;
  logic                    i_s_arvalid = 1'b0;
  logic [     AXIL_AW-1:0] i_s_araddr = '0;
  logic                    i_s_rready = 1'b1;

  // Outputs
  logic                    o_smp_tready;
  logic                    o_scr_valid;
  logic [       CTX_W-1:0] o_scr_ctx;
  logic [    CREDIT_W-1:0] o_scr_count;
  logic                    o_scr_clear;
  logic                    o_m_arvalid;
  logic [      AXI_AW-1:0] o_m_araddr;
  logic [     AXI_IDW-1:0] o_m_arid;
  logic [             7:0] o_m_arlen;
  logic [             2:0] o_m_arsize;
  logic [             1:0] o_m_arburst;
  logic                    o_m_rready;
  logic                    o_llr_tvalid;
  logic [  LLR_DATA_W-1:0] o_llr_tdata;
  logic [LLR_PER_BEAT-1:0] o_llr_tkeep;
  logic                    o_llr_tlast;
  logic [       CTX_W-1:0] o_llr_tid;
  logic                    o_lab_valid;
  logic [       CTX_W-1:0] o_lab_ctx;
  logic                    o_s_awready;
  logic                    o_s_wready;
  logic                    o_s_bvalid;
  logic [             1:0] o_s_bresp;
  logic                    o_s_arready;
  logic                    o_s_rvalid;
  logic [     AXIL_DW-1:0] o_s_rdata;
  logic [             1:0] o_s_rresp;
  logic                    o_irq;
  logic                    o_active;

  jmd_top dut (.*);

  always #1.25 i_clk = ~i_clk;

  // Control outputs in port order
  logic [12:0] control;
  assign control = {
    o_smp_tready, o_scr_valid, o_m_arvalid, o_m_rready, o_llr_tvalid, o_lab_valid,
    o_s_awready, o_s_wready, o_s_bvalid, o_s_arready, o_s_rvalid, o_irq, o_active
  };

  int errors = 0;

  task automatic check(input string phase, input int cycle);
    if ($isunknown(control)) begin
      errors++;
      if (errors <= 10) $display("FAIL %s cycle %0d: control outputs %b", phase, cycle, control);
    end
  endtask

  initial begin
    // Reset from X, sampled just before each rising edge
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge i_clk);
      if (cycle > 0) begin
        check("reset", cycle);
        if (control !== '0) begin
          errors++;
          $display("FAIL reset cycle %0d: control outputs %b, expected all low", cycle, control);
        end
      end
    end
    i_rst_n = 1'b1;

    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge i_clk);
      check("idle", cycle);
    end

    if (o_smp_tready !== 1'b1 || o_active !== 1'b1) begin
      errors++;
      $display("FAIL idle: o_smp_tready %b o_active %b, expected high", o_smp_tready, o_active);
    end

    if (errors == 0) $display("PASS");
    $finish;
  end

endmodule
