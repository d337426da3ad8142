// Reset check of the synthesized netlist started from X
`timescale 1ns / 10ps

module tb_gate_reset;
  import jmd_pkg::*;

  localparam int RESET_CYCLES = 16;
  localparam int IDLE_CYCLES = 2000;

  logic                    i_clk = 1'b0;
  logic                    i_rst_n = 1'b0;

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

  // Control outputs in port order, every one low while i_rst_n is low
  logic [12:0] control;
  assign control = {
    o_smp_tready,
    o_scr_valid,
    o_m_arvalid,
    o_m_rready,
    o_llr_tvalid,
    o_lab_valid,
    o_s_awready,
    o_s_wready,
    o_s_bvalid,
    o_s_arready,
    o_s_rvalid,
    o_irq,
    o_active
  };

  localparam logic [AXIL_AW-1:0] CTX0_CMD = 12'h140;
  localparam logic [AXIL_DW-1:0] CMD_ENABLE = 32'h1;
  localparam int WAIT_CYCLES = 200;

  int errors = 0;
  int cycle = 0;
  int credit_messages = 0;
  int clear_unknown = 0;
  string phase = "reset";

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("FAIL %s cycle %0d: %s", phase, cycle, message);
  endtask

  // Checks between edges from the first edge on. o_scr_clear qualifies a
  // credit message and is not reset, so it must be known only with
  // o_scr_valid, and the cycles in which it is unknown are counted.
  always @(negedge i_clk) begin
    if ($isunknown(control)) fail($sformatf("control outputs %b", control));
    if (!i_rst_n && control !== '0)
      fail($sformatf("control outputs %b, expected all low", control));
    if (o_scr_valid === 1'b1) begin
      credit_messages++;
      if ($isunknown(o_scr_clear)) fail("o_scr_clear unknown with o_scr_valid");
    end
    if ($isunknown(o_scr_clear)) clear_unknown++;
    cycle++;
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge i_clk);
  endtask

  // One AXI4-Lite write, called just after a falling edge
  task automatic axil_write(input logic [AXIL_AW-1:0] address, input logic [AXIL_DW-1:0] data);
    logic aw_taken;
    logic w_taken;
    int   waited;

    i_s_awvalid = 1'b1;
    i_s_awaddr  = address;
    i_s_wvalid  = 1'b1;
    i_s_wdata   = data;
    i_s_wstrb   = 4'hF;
    waited      = 0;
    while ((i_s_awvalid || i_s_wvalid) && waited < WAIT_CYCLES) begin
      aw_taken = i_s_awvalid && o_s_awready === 1'b1;
      w_taken  = i_s_wvalid && o_s_wready === 1'b1;
      @(negedge i_clk);
      if (aw_taken) i_s_awvalid = 1'b0;
      if (w_taken) i_s_wvalid = 1'b0;
      waited++;
    end
    while (o_s_bvalid !== 1'b1 && waited < WAIT_CYCLES) begin
      @(negedge i_clk);
      waited++;
    end
    if (waited >= WAIT_CYCLES) fail($sformatf("no response to the write of %h", address));
    else if (o_s_bresp !== 2'b00) fail($sformatf("write of %h answered %b", address, o_s_bresp));
    @(negedge i_clk);
  endtask

  initial begin
    // o_active is gated by i_rst_n, so it is low before the first edge
    #0.5;
    if (o_active !== 1'b0)
      fail($sformatf("o_active %b before the first edge, expected low", o_active));

    wait_cycles(RESET_CYCLES);
    i_rst_n = 1'b1;
    phase   = "idle";
    wait_cycles(IDLE_CYCLES);
    if (o_smp_tready !== 1'b1 || o_active !== 1'b1) begin
      fail($sformatf("o_smp_tready %b o_active %b, expected high", o_smp_tready, o_active));
    end

    // Enabling a context grants its reserve in a credit message
    phase = "enable";
    axil_write(CTX0_CMD, CMD_ENABLE);
    wait_cycles(WAIT_CYCLES);
    if (credit_messages == 0) fail("no credit message after context 0 was enabled");

    $display("jmd_top: %0d control outputs low in reset and known for %0d cycles from X",
             $bits(control), cycle);
    $display("jmd_top: %0d credit messages, o_scr_clear unknown in %0d cycles", credit_messages,
             clear_unknown);
    if (errors == 0) $display("PASS");
    $finish;
  end

endmodule
