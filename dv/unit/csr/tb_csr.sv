// jmd_csr testbench: reset values, write rules, commit, events, interrupt and concurrency
module tb_csr;
  import jmd_pkg::*;
  import tb_common_pkg::*;

  timeunit 1ns; timeprecision 10ps;

  localparam int RING_IDX_W = 16;
  localparam int STATS = 7;
  localparam int RELEASE_STATS = 5;
  localparam int LAST_CTX = NUM_CTX - 1;
  localparam int SPEC_RATE_SUM = 512;
  localparam int SMP_SHARED = SMP_PAGES - NUM_CTX * SMP_RSV_PAGES;
  localparam int EGR_SHARED = EGR_PAGES - NUM_CTX * 3;
  localparam int APR_SHARED = NUM_CTX * 128 / 16 - NUM_CTX * 6;

  // Register offsets
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CAPS = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_IRQ_STATUS = 12'h010;
  localparam logic [11:0] A_POOLS = 12'h014;
  localparam logic [11:0] R_CFG = 12'h00;
  localparam logic [11:0] R_CFG_CLAMP = 12'h04;
  localparam logic [11:0] R_CFG_COMMIT = 12'h08;
  localparam logic [11:0] R_CFG_STATUS = 12'h0C;
  localparam logic [11:0] R_CFG_ACTIVE = 12'h10;
  localparam logic [11:0] R_CFG_ACT_CLMP = 12'h14;
  localparam logic [11:0] R_WEIGHT = 12'h18;
  localparam logic [11:0] R_RATE = 12'h1C;
  localparam logic [11:0] R_SMP_CEIL = 12'h20;
  localparam logic [11:0] R_EGR_RSV = 12'h24;
  localparam logic [11:0] R_RING_BASE_LO = 12'h28;
  localparam logic [11:0] R_RING_BASE_HI = 12'h2C;
  localparam logic [11:0] R_RING_SIZE = 12'h30;
  localparam logic [11:0] R_RING_PROD = 12'h34;
  localparam logic [11:0] R_RING_CONS = 12'h38;
  localparam logic [11:0] R_AXI_LIMIT = 12'h3C;
  localparam logic [11:0] R_CTX_CMD = 12'h40;
  localparam logic [11:0] R_CTX_STATE = 12'h44;
  localparam logic [11:0] R_FAULT = 12'h48;
  localparam logic [11:0] R_EVENT = 12'h4C;
  localparam logic [11:0] R_EVENT_EN = 12'h50;
  localparam logic [11:0] R_STAT_VEC = 12'h54;
  localparam logic [11:0] R_STAT_CLR = 12'h68;
  localparam logic [11:0] R_APR_CEIL = 12'h6C;
  localparam logic [11:0] R_STAT_APR_DROP = 12'h70;

  localparam logic [31:0] CFG_RESET = 32'h1000_0204;
  localparam logic [31:0] EVT_FAULT = 32'h01;
  localparam logic [31:0] EVT_RESET_DONE = 32'h02;
  localparam logic [31:0] EVT_DRAIN_DONE = 32'h04;
  localparam logic [31:0] EVT_CFG_ERR = 32'h08;
  localparam logic [31:0] EVT_CFG_BUSY = 32'h10;
  localparam logic [31:0] EVT_RSV_ERR = 32'h20;
  localparam logic [31:0] EVT_RATE_ERR = 32'h40;
  localparam logic [31:0] EVT_ALL = 32'h7F;

  logic                        clk;
  logic                        rst_n;

  logic                        s_awvalid;
  logic                        s_awready;
  logic       [   AXIL_AW-1:0] s_awaddr;
  logic                        s_wvalid;
  logic                        s_wready;
  logic       [   AXIL_DW-1:0] s_wdata;
  logic       [           3:0] s_wstrb;
  logic                        s_bvalid;
  logic                        s_bready;
  logic       [           1:0] s_bresp;
  logic                        s_arvalid;
  logic                        s_arready;
  logic       [   AXIL_AW-1:0] s_araddr;
  logic                        s_rvalid;
  logic                        s_rready;
  logic       [   AXIL_DW-1:0] s_rdata;
  logic       [           1:0] s_rresp;
  logic                        irq;
  logic       [    AXI_AW-1:0] ring_base         [NUM_CTX];
  logic       [           3:0] ring_size         [NUM_CTX];
  logic       [RING_IDX_W-1:0] ring_prod         [NUM_CTX];
  logic       [RING_IDX_W-1:0] ring_cons         [NUM_CTX];
  logic       [           3:0] axi_limit         [NUM_CTX];
  logic                        quiesce;
  logic                        quiesced;
  logic                        quiesced_follows;
  mode_t                       cfg_active        [NUM_CTX];
  mode_t                       cfg_pending       [NUM_CTX];
  logic       [   NUM_CTX-1:0] cfg_pending_valid;
  logic       [RING_IDX_W-1:0] cfg_pending_idx   [NUM_CTX];
  logic       [   NUM_CTX-1:0] cfg_apply;
  logic       [           4:0] weight            [NUM_CTX];
  logic       [           7:0] rate              [NUM_CTX];
  logic       [           7:0] ceil              [NUM_CTX];
  logic       [           7:0] smp_ceil          [NUM_CTX];
  logic       [           7:0] egr_rsv           [NUM_CTX];
  logic       [           7:0] egr_ceil          [NUM_CTX];
  logic       [           7:0] apr_ceil          [NUM_CTX];
  logic       [           7:0] apr_free_pages;
  logic       [   NUM_CTX-1:0] cmd_enable;
  logic       [   NUM_CTX-1:0] cmd_drain;
  logic       [   NUM_CTX-1:0] cmd_reset;
  ctx_state_e                  ctx_state         [NUM_CTX];
  logic       [   EPOCH_W-1:0] ctx_epoch         [NUM_CTX];
  logic       [   NUM_CTX-1:0] ctx_flush;
  logic       [           4:0] fault_cause       [NUM_CTX];
  logic       [   NUM_CTX-1:0] evt_fault;
  logic       [   NUM_CTX-1:0] evt_reset_done;
  logic       [   NUM_CTX-1:0] evt_drain_done;
  logic       [          31:0] stat              [NUM_CTX] [STATS];
  logic       [   NUM_CTX-1:0] stat_clr;

  initial clk = 1'b0;
  always #1.25 clk = !clk;

  jmd_csr u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_s_awvalid        (s_awvalid),
      .o_s_awready        (s_awready),
      .i_s_awaddr         (s_awaddr),
      .i_s_wvalid         (s_wvalid),
      .o_s_wready         (s_wready),
      .i_s_wdata          (s_wdata),
      .i_s_wstrb          (s_wstrb),
      .o_s_bvalid         (s_bvalid),
      .i_s_bready         (s_bready),
      .o_s_bresp          (s_bresp),
      .i_s_arvalid        (s_arvalid),
      .o_s_arready        (s_arready),
      .i_s_araddr         (s_araddr),
      .o_s_rvalid         (s_rvalid),
      .i_s_rready         (s_rready),
      .o_s_rdata          (s_rdata),
      .o_s_rresp          (s_rresp),
      .o_irq              (irq),
      .o_ring_base        (ring_base),
      .o_ring_size        (ring_size),
      .o_ring_prod        (ring_prod),
      .i_ring_cons        (ring_cons),
      .o_axi_limit        (axi_limit),
      .o_quiesce          (quiesce),
      .i_quiesced         (quiesced_follows ? quiesce : quiesced),
      .o_cfg_active       (cfg_active),
      .o_cfg_pending      (cfg_pending),
      .o_cfg_pending_valid(cfg_pending_valid),
      .o_cfg_pending_idx  (cfg_pending_idx),
      .i_cfg_apply        (cfg_apply),
      .o_weight           (weight),
      .o_rate             (rate),
      .o_ceil             (ceil),
      .o_smp_ceil         (smp_ceil),
      .o_egr_rsv          (egr_rsv),
      .o_egr_ceil         (egr_ceil),
      .o_apr_ceil         (apr_ceil),
      .i_apr_free_pages   (apr_free_pages),
      .o_cmd_enable       (cmd_enable),
      .o_cmd_drain        (cmd_drain),
      .o_cmd_reset        (cmd_reset),
      .i_ctx_state        (ctx_state),
      .i_ctx_epoch        (ctx_epoch),
      .i_ctx_flush        (ctx_flush),
      .i_fault_cause      (fault_cause),
      .i_evt_fault        (evt_fault),
      .i_evt_reset_done   (evt_reset_done),
      .i_evt_drain_done   (evt_drain_done),
      .i_stat             (stat),
      .o_stat_clr         (stat_clr)
  );

  tb_random    rng;
  int unsigned errors;
  int unsigned checks;

  function automatic void error(string text);
    if (errors < 20) begin
      $display("FAIL %0t: %s", $time, text);
    end
    errors++;
  endfunction

  function automatic void expect_eq(string what, logic [31:0] got, logic [31:0] want);
    checks++;
    if (got !== want) begin
      error($sformatf("%s: read %h, expected %h", what, got, want));
    end
  endfunction

  // Context numbers are ints of which only the low bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [11:0] ctx_addr(int c, logic [11:0] offset);
    return 12'h100 + 12'(c) * 12'h80 + offset;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The release counters, then STAT_APR_DROP and STAT_APR_LEN after STAT_CLR
  // and APR_CEIL
  function automatic logic [11:0] stat_offset(int s);
    return s < RELEASE_STATS ? R_STAT_VEC + 12'(4 * s) : R_STAT_APR_DROP + 12'(4 * (s - RELEASE_STATS));
  endfunction

  // POOLS with the free a priori pages that the testbench drives
  function automatic logic [31:0] pools_value(int sample, int egress);
    return 32'(sample) | (32'(apr_free_pages) << 8) | (32'(egress) << 16);
  endfunction

  function automatic logic [31:0] cfg_value(int nr, int nt, int mod, int k, int scale);
    return 32'(nr) | (32'(nt) << 8) | (32'(mod) << 12) | (32'(k) << 16) | (32'(scale) << 24);
  endfunction

  // AXI4-Lite master
  task automatic write_strb(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    int aw_delay = int'(rng.below(3));
    int w_delay = int'(rng.below(3));
    fork
      begin
        repeat (aw_delay) @(posedge clk);
        s_awvalid <= 1'b1;
        s_awaddr  <= addr;
        @(posedge clk);
        while (!s_awready) @(posedge clk);
        s_awvalid <= 1'b0;
      end
      begin
        repeat (w_delay) @(posedge clk);
        s_wvalid <= 1'b1;
        s_wdata  <= data;
        s_wstrb  <= strb;
        @(posedge clk);
        while (!s_wready) @(posedge clk);
        s_wvalid <= 1'b0;
      end
    join
    s_bready <= rng.chance(70);
    @(posedge clk);
    while (!(s_bvalid && s_bready)) begin
      s_bready <= rng.chance(70);
      @(posedge clk);
    end
    if (s_bresp != 2'b00) begin
      error("BRESP not OKAY");
    end
    s_bready <= 1'b0;
  endtask

  task automatic write(logic [11:0] addr, logic [31:0] data);
    write_strb(addr, data, 4'hF);
  endtask

  task automatic read(logic [11:0] addr, output logic [31:0] data);
    s_arvalid <= 1'b1;
    s_araddr  <= addr;
    @(posedge clk);
    while (!s_arready) @(posedge clk);
    s_arvalid <= 1'b0;
    s_rready  <= rng.chance(70);
    @(posedge clk);
    while (!(s_rvalid && s_rready)) begin
      s_rready <= rng.chance(70);
      @(posedge clk);
    end
    data = s_rdata;
    if (s_rresp != 2'b00) begin
      error("RRESP not OKAY");
    end
    s_rready <= 1'b0;
  endtask

  task automatic check_reg(string what, logic [11:0] addr, logic [31:0] want);
    logic [31:0] data;
    read(addr, data);
    expect_eq($sformatf("%s (%h)", what, addr), data, want);
  endtask

  // Write and read accepted in the same cycle, with AW and W together
  task automatic write_and_read(logic [11:0] waddr, logic [31:0] wdata, logic [11:0] raddr,
                                output logic [31:0] rdata);
    while (!(s_awready && s_wready && s_arready)) @(posedge clk);
    s_awvalid <= 1'b1;
    s_awaddr  <= waddr;
    s_wvalid  <= 1'b1;
    s_wdata   <= wdata;
    s_wstrb   <= 4'hF;
    s_arvalid <= 1'b1;
    s_araddr  <= raddr;
    s_bready  <= 1'b1;
    s_rready  <= 1'b1;
    @(posedge clk);
    if (!(s_awready && s_wready && s_arready)) begin
      error("same-cycle write and read not accepted together");
    end
    s_awvalid <= 1'b0;
    s_wvalid  <= 1'b0;
    s_arvalid <= 1'b0;
    while (!s_rvalid) @(posedge clk);
    rdata = s_rdata;
    while (!s_bvalid) @(posedge clk);
    @(posedge clk);
    s_bready <= 1'b0;
    s_rready <= 1'b0;
  endtask

  // Write whose AW and W are accepted together, with a pulse on another input
  // in the cycle the register file performs it
  localparam int PULSE_APPLY = 0;
  localparam int PULSE_FLUSH = 1;
  localparam int PULSE_RESET_DONE = 2;

  // The context number is an int here too
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic drive_pulse(int which, int c, logic value);
    case (which)
      PULSE_APPLY: cfg_apply[c] <= value;
      PULSE_FLUSH: ctx_flush[c] <= value;
      default: evt_reset_done[c] <= value;
    endcase
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic write_with_pulse(logic [11:0] addr, logic [31:0] data, int which, int c);
    while (!(s_awready && s_wready)) @(posedge clk);
    s_awvalid <= 1'b1;
    s_awaddr  <= addr;
    s_wvalid  <= 1'b1;
    s_wdata   <= data;
    s_wstrb   <= 4'hF;
    @(posedge clk);
    s_awvalid <= 1'b0;
    s_wvalid  <= 1'b0;
    drive_pulse(which, c, 1'b1);
    @(posedge clk);
    drive_pulse(which, c, 1'b0);
    s_bready <= 1'b1;
    while (!s_bvalid) @(posedge clk);
    @(posedge clk);
    s_bready <= 1'b0;
  endtask

  // End of a drain: the first DISABLED cycle carries DRAIN_DONE. In that
  // cycle the doorbell, consumer index and pending configuration leave as 0.
  task automatic complete(int c);
    ring_cons[c] <= 16'h0011;
    ctx_state[c] <= CTX_DISABLED;
    evt_drain_done[c] <= 1'b1;
    @(negedge clk);
    expect_eq("o_ring_prod at completion", 32'(ring_prod[c]), 32'h0);
    expect_eq("o_cfg_pending_valid at completion", 32'(cfg_pending_valid[c]), 32'h0);
    @(posedge clk);
    evt_drain_done[c] <= 1'b0;
    ring_cons[c] <= '0;
    write(ctx_addr(c, R_EVENT), EVT_DRAIN_DONE);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Reset values of every register
  task automatic test_reset_values();
    check_reg("ID", A_ID, 32'h4A4D4401);
    check_reg("CAPS", A_CAPS, 32'(NUM_CTX) | (32'(NR_MAX) << 8) | (32'(NT_MAX) << 16) |
              (32'(K_MAX) << 24) | (32'd1 << 31));
    check_reg("CTRL", A_CTRL, '0);
    check_reg("STATUS", A_STATUS, '0);
    check_reg("IRQ_STATUS", A_IRQ_STATUS, '0);
    check_reg("POOLS", A_POOLS, pools_value(SMP_SHARED, EGR_SHARED));
    check_reg("unmapped global", 12'h018, '0);
    check_reg("unmapped global", 12'h0FC, '0);
    check_reg("past the last context", ctx_addr(NUM_CTX, R_CFG), '0);
    check_reg("past the last context", 12'hFFC, '0);
    foreach (ctx_state[c]) begin
      if (c != 0 && c != LAST_CTX && !rng.chance(25)) begin
        continue;
      end
      check_reg("CFG", ctx_addr(c, R_CFG), CFG_RESET);
      check_reg("CFG_CLAMP", ctx_addr(c, R_CFG_CLAMP), 32'd127);
      check_reg("CFG_COMMIT", ctx_addr(c, R_CFG_COMMIT), '0);
      check_reg("CFG_STATUS", ctx_addr(c, R_CFG_STATUS), '0);
      check_reg("CFG_ACTIVE", ctx_addr(c, R_CFG_ACTIVE), CFG_RESET);
      check_reg("CFG_ACT_CLMP", ctx_addr(c, R_CFG_ACT_CLMP), 32'd127);
      check_reg("WEIGHT", ctx_addr(c, R_WEIGHT), 32'd1);
      check_reg("RATE", ctx_addr(c, R_RATE), '0);
      check_reg("SMP_CEIL", ctx_addr(c, R_SMP_CEIL), 32'(SMP_SHARED / 2));
      check_reg("EGR_RSV", ctx_addr(c, R_EGR_RSV), 32'd3 | (32'(EGR_SHARED / 2) << 16));
      check_reg("RING_BASE_LO", ctx_addr(c, R_RING_BASE_LO), '0);
      check_reg("RING_BASE_HI", ctx_addr(c, R_RING_BASE_HI), '0);
      check_reg("RING_SIZE", ctx_addr(c, R_RING_SIZE), 32'd4);
      check_reg("RING_PROD", ctx_addr(c, R_RING_PROD), '0);
      check_reg("RING_CONS", ctx_addr(c, R_RING_CONS), '0);
      check_reg("AXI_LIMIT", ctx_addr(c, R_AXI_LIMIT), 32'd2);
      check_reg("CTX_CMD", ctx_addr(c, R_CTX_CMD), '0);
      check_reg("CTX_STATE", ctx_addr(c, R_CTX_STATE), '0);
      check_reg("FAULT", ctx_addr(c, R_FAULT), '0);
      check_reg("EVENT", ctx_addr(c, R_EVENT), '0);
      check_reg("EVENT_EN", ctx_addr(c, R_EVENT_EN), '0);
      for (int s = 0; s < STATS; s++) begin
        check_reg("STAT", ctx_addr(c, stat_offset(s)), '0);
      end
      check_reg("STAT_CLR", ctx_addr(c, R_STAT_CLR), '0);
      check_reg("APR_CEIL", ctx_addr(c, R_APR_CEIL), 32'(APR_SHARED / 2));
      expect_eq("o_apr_ceil", 32'(apr_ceil[c]), 32'(APR_SHARED / 2));
      check_reg("unmapped context word", ctx_addr(c, 12'h78), '0);
      check_reg("unmapped context word", ctx_addr(c, 12'h7C), '0);
    end
    if (cfg_pending_valid != '0) begin
      error("pending configuration out of reset");
    end
  endtask

  // Plain read-write registers, refused values and the while-disabled rule
  task automatic test_rw_rules();
    int          c = int'(rng.below(NUM_CTX));
    logic [31:0] base = 32'(rng.next()) & 32'hFFFF_FFF0;
    write(ctx_addr(c, R_WEIGHT), 32'd16);
    check_reg("WEIGHT 16", ctx_addr(c, R_WEIGHT), 32'd16);
    write(ctx_addr(c, R_WEIGHT), 32'd0);
    write(ctx_addr(c, R_WEIGHT), 32'd17);
    check_reg("WEIGHT out of range", ctx_addr(c, R_WEIGHT), 32'd16);
    expect_eq("o_weight", 32'(weight[c]), 32'd16);
    write(ctx_addr(c, R_RATE), 32'hFFFF_FFF0);
    check_reg("RATE", ctx_addr(c, R_RATE), 32'h00FF_00F0);
    expect_eq("o_rate", 32'({ceil[c], rate[c]}), 32'hFFF0);
    write(ctx_addr(c, R_RATE), 32'h0);
    write(ctx_addr(c, R_AXI_LIMIT), 32'd8);
    write(ctx_addr(c, R_AXI_LIMIT), 32'd9);
    write(ctx_addr(c, R_AXI_LIMIT), 32'd0);
    check_reg("AXI_LIMIT", ctx_addr(c, R_AXI_LIMIT), 32'd8);
    expect_eq("o_axi_limit", 32'(axi_limit[c]), 32'd8);

    // Disabled: configuration writes land
    write(ctx_addr(c, R_RING_BASE_LO), base | 32'hF);
    write(ctx_addr(c, R_RING_BASE_HI), 32'h0000_01A5);
    write(ctx_addr(c, R_RING_SIZE), 32'd12);
    write(ctx_addr(c, R_RING_SIZE), 32'd13);
    write(ctx_addr(c, R_RING_SIZE), 32'd0);
    write(ctx_addr(c, R_SMP_CEIL), 32'h1234_5677);
    write(ctx_addr(c, R_APR_CEIL), 32'h89AB_CDEF);
    check_reg("RING_BASE_LO", ctx_addr(c, R_RING_BASE_LO), base);
    check_reg("RING_BASE_HI", ctx_addr(c, R_RING_BASE_HI), 32'hA5);
    check_reg("RING_SIZE", ctx_addr(c, R_RING_SIZE), 32'd12);
    check_reg("SMP_CEIL", ctx_addr(c, R_SMP_CEIL), 32'h77);
    expect_eq("o_smp_ceil", 32'(smp_ceil[c]), 32'h77);
    check_reg("APR_CEIL", ctx_addr(c, R_APR_CEIL), 32'hEF);
    expect_eq("o_apr_ceil", 32'(apr_ceil[c]), 32'hEF);
    expect_eq("o_ring_size", 32'(ring_size[c]), 32'd12);
    expect_eq("o_ring_base", ring_base[c][31:0], base);
    expect_eq("o_ring_base high", 32'(ring_base[c][39:32]), 32'hA5);

    // Running: they are ignored, the doorbell is not
    foreach (ctx_state[i]) begin
      ctx_state[i] <= CTX_RUNNING;
    end
    @(posedge clk);
    write(ctx_addr(c, R_RING_BASE_LO), 32'h10);
    write(ctx_addr(c, R_RING_BASE_HI), 32'h3);
    write(ctx_addr(c, R_RING_SIZE), 32'd2);
    write(ctx_addr(c, R_SMP_CEIL), 32'd1);
    write(ctx_addr(c, R_APR_CEIL), 32'd2);
    write(ctx_addr(c, R_EGR_RSV), 32'h0001_0004);
    write(ctx_addr(c, R_RING_PROD), 32'hABCD_1234);
    check_reg("RING_BASE_LO running", ctx_addr(c, R_RING_BASE_LO), base);
    check_reg("RING_BASE_HI running", ctx_addr(c, R_RING_BASE_HI), 32'hA5);
    check_reg("RING_SIZE running", ctx_addr(c, R_RING_SIZE), 32'd12);
    check_reg("SMP_CEIL running", ctx_addr(c, R_SMP_CEIL), 32'h77);
    check_reg("APR_CEIL running", ctx_addr(c, R_APR_CEIL), 32'hEF);
    expect_eq("o_apr_ceil running", 32'(apr_ceil[c]), 32'hEF);
    check_reg("EGR_RSV running", ctx_addr(c, R_EGR_RSV), 32'd3 | (32'(EGR_SHARED / 2) << 16));
    check_reg("no event for a write while running", ctx_addr(c, R_EVENT), 32'h0);
    check_reg("RING_PROD running", ctx_addr(c, R_RING_PROD), 32'h1234);
    expect_eq("o_ring_prod", 32'(ring_prod[c]), 32'h1234);

    // Read-only registers and partial strobes
    write(ctx_addr(c, R_RING_CONS), 32'h55);
    write(ctx_addr(c, R_CFG_ACTIVE), 32'h0);
    write(A_ID, 32'h0);
    write_strb(ctx_addr(c, R_RING_PROD), 32'h7777, 4'h3);
    check_reg("RING_CONS read-only", ctx_addr(c, R_RING_CONS), 32'(ring_cons[c]));
    check_reg("CFG_ACTIVE read-only", ctx_addr(c, R_CFG_ACTIVE), CFG_RESET);
    check_reg("ID read-only", A_ID, 32'h4A4D4401);
    check_reg("partial strobe ignored", ctx_addr(c, R_RING_PROD), 32'h1234);

    // The flush keeps the doorbell, the completion clears it
    ctx_flush[c] <= 1'b1;
    @(posedge clk);
    ctx_flush[c] <= 1'b0;
    check_reg("RING_PROD after flush", ctx_addr(c, R_RING_PROD), 32'h1234);
    complete(c);
    check_reg("RING_PROD after completion", ctx_addr(c, R_RING_PROD), 32'h0);
    foreach (ctx_state[i]) begin
      ctx_state[i] <= CTX_DISABLED;
    end
    @(posedge clk);
  endtask

  // Commit rules
  task automatic test_commit();
    int          c = int'(rng.below(NUM_CTX));
    logic [31:0] cfg_a = cfg_value(NR_MAX, NT_MAX, 2, 1, 'h35);
    logic [31:0] cfg_b = cfg_value(4, 4, 1, 0, 'h20);
    logic [31:0] cfg_c = cfg_value(5, 3, 0, 1, 'h11);
    logic [31:0] data;

    // Disabled with nothing outstanding: at once
    write(ctx_addr(c, R_CFG), cfg_a);
    write(ctx_addr(c, R_CFG_CLAMP), 32'h45);
    check_reg("CFG shadow", ctx_addr(c, R_CFG), cfg_a);
    check_reg("CFG_ACTIVE before commit", ctx_addr(c, R_CFG_ACTIVE), CFG_RESET);
    write(ctx_addr(c, R_CFG_COMMIT), 32'h1);
    check_reg("CFG_ACTIVE at once", ctx_addr(c, R_CFG_ACTIVE), cfg_a);
    check_reg("CFG_ACT_CLMP at once", ctx_addr(c, R_CFG_ACT_CLMP), 32'h45);
    check_reg("CFG_STATUS at once", ctx_addr(c, R_CFG_STATUS), 32'h0);
    expect_eq("o_cfg_active.nt", 32'(cfg_active[c].nt), 32'(NT_MAX));

    // Writing 0 to CFG_COMMIT does nothing
    write(ctx_addr(c, R_CFG), cfg_b);
    write(ctx_addr(c, R_CFG_COMMIT), 32'h0);
    check_reg("commit of 0", ctx_addr(c, R_CFG_ACTIVE), cfg_a);

    // Disabled with descriptors posted: pending at RING_PROD
    write(ctx_addr(c, R_RING_PROD), 32'd3);
    write(ctx_addr(c, R_CFG_COMMIT), 32'h1);
    check_reg("CFG_STATUS pending", ctx_addr(c, R_CFG_STATUS), 32'h0003_0001);
    check_reg("CFG_ACTIVE unchanged", ctx_addr(c, R_CFG_ACTIVE), cfg_a);
    expect_eq("o_cfg_pending_valid", 32'(cfg_pending_valid[c]), 32'h1);
    expect_eq("o_cfg_pending_idx", 32'(cfg_pending_idx[c]), 32'd3);
    expect_eq("o_cfg_pending.nr", 32'(cfg_pending[c].nr), 32'd4);

    // Running: replacement while RING_PROD still equals PENDING_IDX
    ctx_state[c] <= CTX_RUNNING;
    write(ctx_addr(c, R_CFG), cfg_c);
    write(ctx_addr(c, R_CFG_COMMIT), 32'h1);
    check_reg("CFG_STATUS replaced", ctx_addr(c, R_CFG_STATUS), 32'h0003_0001);
    expect_eq("replaced o_cfg_pending.nr", 32'(cfg_pending[c].nr), 32'd5);
    check_reg("no event on replacement", ctx_addr(c, R_EVENT), 32'h0);

    // Busy once a descriptor has been posted since
    write(ctx_addr(c, R_RING_PROD), 32'd4);
    write(ctx_addr(c, R_CFG), cfg_b);
    write(ctx_addr(c, R_CFG_COMMIT), 32'h1);
    check_reg("CFG_BUSY", ctx_addr(c, R_EVENT), EVT_CFG_BUSY);
    check_reg("pending kept", ctx_addr(c, R_CFG_STATUS), 32'h0003_0001);
    expect_eq("pending kept o_cfg_pending.nr", 32'(cfg_pending[c].nr), 32'd5);

    // The descriptor is read: pending comes into force
    cfg_apply[c] <= 1'b1;
    @(posedge clk);
    cfg_apply[c] <= 1'b0;
    @(posedge clk);
    check_reg("applied CFG_ACTIVE", ctx_addr(c, R_CFG_ACTIVE), cfg_c);
    check_reg("applied CFG_STATUS", ctx_addr(c, R_CFG_STATUS), 32'h0);

    // Invalid commits leave everything as it was
    write(ctx_addr(c, R_EVENT), EVT_CFG_BUSY);
    for (int i = 0; i < 9; i++) begin
      case (i)
        0: data = cfg_value(3, 2, 0, 0, 1);
        1: data = cfg_value(NR_MAX + 1, 2, 0, 0, 1);
        2: data = cfg_value(8, 1, 0, 0, 1);
        3: data = cfg_value(4, 5, 0, 0, 1);
        4: data = cfg_value(NR_MAX, NT_MAX + 1, 0, 0, 1);
        5: data = cfg_value(8, 2, 3, 0, 1);
        6: data = cfg_value(8, 2, 0, 3, 1);
        7: data = cfg_value(8, 2, 0, (K_MAX >= 16) ? 3 : 2, 1);
        default: data = cfg_value(0, 0, 0, 0, 0);
      endcase
      write(ctx_addr(c, R_CFG), data);
      write(ctx_addr(c, R_CFG_COMMIT), 32'h1);
      check_reg($sformatf("CFG_ERR for case %0d", i), ctx_addr(c, R_EVENT), EVT_CFG_ERR);
      check_reg("invalid commit keeps CFG_ACTIVE", ctx_addr(c, R_CFG_ACTIVE), cfg_c);
      check_reg("invalid commit makes nothing pending", ctx_addr(c, R_CFG_STATUS), 32'h0);
      write(ctx_addr(c, R_EVENT), EVT_CFG_ERR);
      check_reg("EVENT cleared", ctx_addr(c, R_EVENT), 32'h0);
    end

    // Reserve minimum: 2 pages hold Nt 8 QPSK, not Nt 6 64QAM
    ctx_state[c] <= CTX_DISABLED;
    write(ctx_addr(c, R_RING_PROD), 32'd0);
    write(ctx_addr(c, R_EGR_RSV), 32'h0000_0002);
    check_reg("EGR_RSV lowered", ctx_addr(c, R_EGR_RSV), 32'h2);
    write(ctx_addr(c, R_CFG), cfg_value(NR_MAX, NT_MAX, 0, 0, 9));
    write(ctx_addr(c, R_CFG_COMMIT), 32'h1);
    check_reg("2 pages fit Nt 8 QPSK", ctx_addr(c, R_CFG_ACTIVE), cfg_value(NR_MAX, NT_MAX, 0, 0, 9
              ));
    write(ctx_addr(c, R_CFG), cfg_value(NR_MAX, (NT_MAX > 6) ? 6 : NT_MAX, 2, 0, 9));
    write(ctx_addr(c, R_CFG_COMMIT), 32'h1);
    check_reg("2 pages refuse a 64QAM group over 16 words", ctx_addr(c, R_EVENT),
              (NT_MAX * 3 > 16) ? EVT_CFG_ERR : 32'h0);
    write(ctx_addr(c, R_EVENT), EVT_ALL);
    write(ctx_addr(c, R_EGR_RSV), 32'd3 | (32'(EGR_SHARED / 2) << 16));
  endtask

  // Commits that meet another event in the same cycle
  task automatic test_commit_races();
    int c = int'(rng.below(NUM_CTX));

    // Pending at 6, RING_PROD moved on: a commit would be busy, but in the
    // cycle the descriptor is read it becomes pending at RING_PROD instead
    ctx_state[c] <= CTX_RUNNING;
    write(ctx_addr(c, R_RING_PROD), 32'd6);
    write(ctx_addr(c, R_CFG), cfg_value(6, 2, 1, 1, 3));
    write(ctx_addr(c, R_CFG_COMMIT), 32'h1);
    write(ctx_addr(c, R_RING_PROD), 32'd7);
    write(ctx_addr(c, R_CFG), cfg_value(7, 3, 2, 0, 4));
    write_with_pulse(ctx_addr(c, R_CFG_COMMIT), 32'h1, PULSE_APPLY, c);
    check_reg("commit meets apply: pending at RING_PROD", ctx_addr(c, R_CFG_STATUS), 32'h0007_0001);
    check_reg("commit meets apply: applied", ctx_addr(c, R_CFG_ACTIVE), cfg_value(6, 2, 1, 1, 3));
    check_reg("commit meets apply: no event", ctx_addr(c, R_EVENT), 32'h0);

    // The flush keeps the pending configuration and the doorbell
    ctx_state[c] <= CTX_RESETTING;
    write_with_pulse(ctx_addr(c, R_CFG), cfg_value(8, 4, 0, 0, 5), PULSE_FLUSH, c);
    check_reg("flush keeps pending", ctx_addr(c, R_CFG_STATUS), 32'h0007_0001);
    check_reg("flush keeps RING_PROD", ctx_addr(c, R_RING_PROD), 32'h7);

    // A commit in the first DISABLED cycle finds the completion done and
    // takes effect at once
    ctx_state[c] <= CTX_DISABLED;
    write_with_pulse(ctx_addr(c, R_CFG_COMMIT), 32'h1, PULSE_RESET_DONE, c);
    check_reg("commit meets completion: at once", ctx_addr(c, R_CFG_ACTIVE),
              cfg_value(8, 4, 0, 0, 5));
    check_reg("commit meets completion: nothing pending", ctx_addr(c, R_CFG_STATUS), 32'h0);
    check_reg("completion clears RING_PROD", ctx_addr(c, R_RING_PROD), 32'h0);
    check_reg("commit meets completion: no commit event", ctx_addr(c, R_EVENT), EVT_RESET_DONE);
    write(ctx_addr(c, R_EVENT), EVT_RESET_DONE);

    // The completion clears a pending configuration, and a doorbell written
    // in the first DISABLED cycle is kept
    write(ctx_addr(c, R_RING_PROD), 32'd3);
    write(ctx_addr(c, R_CFG), cfg_value(6, 2, 1, 1, 3));
    write(ctx_addr(c, R_CFG_COMMIT), 32'h1);
    check_reg("pending before completion", ctx_addr(c, R_CFG_STATUS), 32'h0003_0001);
    ctx_state[c] <= CTX_DRAINING;
    @(posedge clk);
    ctx_state[c] <= CTX_DISABLED;
    write_with_pulse(ctx_addr(c, R_RING_PROD), 32'd5, PULSE_RESET_DONE, c);
    check_reg("completion clears pending", ctx_addr(c, R_CFG_STATUS), 32'h0);
    check_reg("completion keeps CFG_ACTIVE", ctx_addr(c, R_CFG_ACTIVE), cfg_value(8, 4, 0, 0, 5));
    check_reg("doorbell in the first DISABLED cycle kept", ctx_addr(c, R_RING_PROD), 32'h5);
    write(ctx_addr(c, R_EVENT), EVT_RESET_DONE);
    write(ctx_addr(c, R_RING_PROD), 32'd0);
  endtask

  // Egress reserve pool
  task automatic test_reserve_pool();
    int c0 = 0;
    int c1 = LAST_CTX;
    int others = (NUM_CTX - 2) * 3;
    int room = EGR_PAGES - others;
    write(ctx_addr(c0, R_EGR_RSV), 32'(room - 3) | 32'h0005_0000);
    check_reg("reserve up to the pool", ctx_addr(c0, R_EGR_RSV), 32'(room - 3) | 32'h0005_0000);
    check_reg("POOLS egress at zero", A_POOLS, pools_value(SMP_SHARED, 0));
    write(ctx_addr(c1, R_EGR_RSV), 32'd4);
    check_reg("reserve past the pool refused", ctx_addr(c1, R_EGR_RSV),
              32'd3 | (32'(EGR_SHARED / 2) << 16));
    check_reg("RSV_ERR for a reserve past the pool", ctx_addr(c1, R_EVENT), EVT_RSV_ERR);
    write(ctx_addr(c1, R_EVENT), EVT_RSV_ERR);
    write(ctx_addr(c1, R_EGR_RSV), 32'd2);
    check_reg("smaller reserve taken", ctx_addr(c1, R_EGR_RSV), 32'd2);
    check_reg("no event for a reserve taken", ctx_addr(c1, R_EVENT), 32'h0);
    check_reg("POOLS egress", A_POOLS, pools_value(SMP_SHARED, 1));
    expect_eq("o_egr_rsv", 32'(egr_rsv[c0]), 32'(room - 3));
    expect_eq("o_egr_ceil", 32'(egr_ceil[c0]), 32'h5);
    write(ctx_addr(c0, R_EGR_RSV), 32'd3 | (32'(EGR_SHARED / 2) << 16));
    write(ctx_addr(c1, R_EGR_RSV), 32'd3 | (32'(EGR_SHARED / 2) << 16));
    check_reg("POOLS restored", A_POOLS, pools_value(SMP_SHARED, EGR_SHARED));

    // The free a priori pages follow the input
    for (int k = 0; k < 4; k++) begin
      apr_free_pages <= 8'(rng.below(APR_SHARED + 1));
      @(posedge clk);
      check_reg("POOLS a priori pages", A_POOLS, pools_value(SMP_SHARED, EGR_SHARED));
    end
    apr_free_pages <= 8'(APR_SHARED);
    @(posedge clk);
  endtask

  // Committed-rate bound: the sum of 2 R + 3 over committed contexts stays
  // within 512, and a committed context's ceiling is 0 or at least R + 2
  function automatic int rate_term(int rate_value);
    return rate_value == 0 ? 0 : 2 * rate_value + 3;
  endfunction

  task automatic expect_rate_refused(string what, int c, logic [31:0] data, logic [31:0] held);
    write(ctx_addr(c, R_RATE), data);
    check_reg({what, ": RATE kept"}, ctx_addr(c, R_RATE), held);
    check_reg({what, ": RATE_ERR"}, ctx_addr(c, R_EVENT), EVT_RATE_ERR);
    expect_eq({what, ": o_rate and o_ceil kept"}, 32'({ceil[c], rate[c]}), 32'({
              held[23:16], held[7:0]}));
    if (irq != ((event_en_of(c) & EVT_RATE_ERR) != 0)) begin
      error({what, ": o_irq does not follow RATE_ERR and its enable"});
    end
    write(ctx_addr(c, R_EVENT), EVT_RATE_ERR);
  endtask

  task automatic expect_rate_taken(string what, int c, logic [31:0] data);
    write(ctx_addr(c, R_RATE), data);
    check_reg({what, ": RATE"}, ctx_addr(c, R_RATE), data & 32'h00FF_00FF);
    check_reg({what, ": no event"}, ctx_addr(c, R_EVENT), 32'h0);
    expect_eq({what, ": o_rate and o_ceil"}, 32'({ceil[c], rate[c]}), 32'({data[23:16], data[7:0]
              }));
  endtask

  task automatic test_rate_bound();
    int last = LAST_CTX;
    int each;
    int sum;
    int top;
    int c = int'(rng.below(NUM_CTX - 1));

    // Fill every context but the last, then the last one up to the bound
    each = (SPEC_RATE_SUM - 3 * NUM_CTX - 2 * 7) / (2 * (NUM_CTX - 1));
    sum  = 0;
    for (int k = 0; k < NUM_CTX - 1; k++) begin
      expect_rate_taken($sformatf("context %0d committed to %0d", k, each), k, 32'(each));
      sum += rate_term(each);
    end
    top = (SPEC_RATE_SUM - sum - 3) / 2;
    write(ctx_addr(last, R_EVENT_EN), EVT_RATE_ERR);
    expect_rate_taken("last context up to the bound", last, 32'(top));
    expect_rate_refused("one past the bound", last, 32'(top + 1), 32'(top));
    if (irq) begin
      error("interrupt still high after RATE_ERR was cleared");
    end
    write(ctx_addr(last, R_EVENT_EN), 32'h0);
    expect_rate_refused("far past the bound, with a ceiling", last, 32'h00FF_00FE, 32'(top));

    // Another context may not grow either, but may shrink or clear at any time
    expect_rate_refused("a full context grows by one", c, 32'(each + 1), 32'(each));
    expect_rate_taken("a full context shrinks", c, 32'(each - 1));
    expect_rate_taken("and grows back", c, 32'(each));
    expect_rate_taken("a full context clears its commitment", c, 32'h0);
    expect_rate_refused("a new commitment that does not fit", c, 32'(each + 2), 32'h0);
    expect_rate_taken("a commitment that fits again", c, 32'(each));

    // Ceiling rule, in every state
    expect_rate_taken("the last context cleared", last, 32'h0);
    expect_rate_refused("ceiling R + 1", last, 32'(2) | (32'(2 + 1) << 16), 32'h0);
    expect_rate_taken("ceiling R + 2", last, 32'(2) | (32'(2 + 2) << 16));
    expect_rate_refused("ceiling R + 1 over a taken value", last, 32'(3) | (32'(3 + 1) << 16),
                        32'(2) | (32'(2 + 2) << 16));
    expect_rate_taken("ceiling 0 with a commitment", last, 32'(3));
    expect_rate_taken("any ceiling without a commitment", last, 32'h0001_0000);
    ctx_state[last] <= CTX_RUNNING;
    @(posedge clk);
    expect_rate_refused("ceiling below R + 2 while running", last, 32'(4) | (32'(5) << 16),
                        32'h0001_0000);
    expect_rate_refused("past the bound while running", last, 32'(top + 1), 32'h0001_0000);
    expect_rate_taken("up to the bound while running", last, 32'(top));
    ctx_state[last] <= CTX_DISABLED;
    @(posedge clk);

    // Leave every context without a commitment
    for (int k = 0; k < NUM_CTX; k++) begin
      expect_rate_taken($sformatf("context %0d cleared", k), k, 32'h0);
    end
  endtask

  // Reserve below the minimum of the configuration in force or pending
  function automatic int reserve_pages(int nt, int mod);
    return (nt * (mod + 1) + 15) / 16 + 1;
  endfunction

  function automatic logic [31:0] event_en_of(int c);
    return 32'(u_dut.event_en_r[c]);
  endfunction

  task automatic expect_reserve_refused(string what, int c, logic [31:0] data, logic [31:0] held);
    logic [31:0] pools;
    read(A_POOLS, pools);
    write(ctx_addr(c, R_EGR_RSV), data);
    check_reg({what, ": EGR_RSV kept"}, ctx_addr(c, R_EGR_RSV), held);
    check_reg({what, ": RSV_ERR"}, ctx_addr(c, R_EVENT), EVT_RSV_ERR);
    check_reg({what, ": POOLS kept"}, A_POOLS, pools);
    expect_eq({what, ": o_egr_rsv kept"}, 32'(egr_rsv[c]), 32'(held[7:0]));
    expect_eq({what, ": o_egr_ceil kept"}, 32'(egr_ceil[c]), 32'(held[23:16]));
    if (irq != ((event_en_of(c) & EVT_RSV_ERR) != 0)) begin
      error({what, ": o_irq does not follow RSV_ERR and its enable"});
    end
    write(ctx_addr(c, R_EVENT), EVT_RSV_ERR);
  endtask

  task automatic test_reserve_min();
    int          c = int'(rng.below(NUM_CTX));
    int          heavy_min = reserve_pages(NT_MAX, 2);
    logic [31:0] light = cfg_value(4, 2, 0, 0, 16);
    logic [31:0] heavy = cfg_value(NR_MAX, NT_MAX, 2, 0, 16);
    logic [31:0] held;

    // In force: the heavy mode needs heavy_min pages
    write(ctx_addr(c, R_EGR_RSV), 32'(heavy_min) | 32'h0009_0000);
    write(ctx_addr(c, R_CFG), heavy);
    write(ctx_addr(c, R_CFG_COMMIT), 32'h1);
    check_reg("heavy mode in force", ctx_addr(c, R_CFG_ACTIVE), heavy);
    held = 32'(heavy_min) | 32'h0009_0000;
    write(ctx_addr(c, R_EVENT_EN), EVT_RSV_ERR);
    expect_reserve_refused("one page short of the mode in force", c,
                           32'(heavy_min - 1) | 32'h0004_0000, held);
    if (irq) begin
      error("interrupt still high after RSV_ERR was cleared");
    end
    write(ctx_addr(c, R_EVENT_EN), 32'h0);
    expect_reserve_refused("reserve of 0", c, 32'h0000_0000, held);
    write(ctx_addr(c, R_EGR_RSV), 32'(heavy_min) | 32'h0004_0000);
    check_reg("reserve at the minimum taken", ctx_addr(c, R_EGR_RSV),
              32'(heavy_min) | 32'h0004_0000);
    check_reg("no event at the minimum", ctx_addr(c, R_EVENT), 32'h0);

    // Pending: light in force, heavy pending for descriptor 1
    write(ctx_addr(c, R_CFG), light);
    write(ctx_addr(c, R_CFG_COMMIT), 32'h1);
    check_reg("light mode in force", ctx_addr(c, R_CFG_ACTIVE), light);
    write(ctx_addr(c, R_RING_PROD), 32'd1);
    write(ctx_addr(c, R_CFG), heavy);
    write(ctx_addr(c, R_CFG_COMMIT), 32'h1);
    check_reg("heavy mode pending", ctx_addr(c, R_CFG_STATUS), 32'h0001_0001);
    held = 32'(heavy_min) | 32'h0004_0000;
    expect_reserve_refused("one page short of the pending mode", c, 32'(heavy_min - 1), held);

    // Once the pending mode is dropped the light minimum applies
    complete(c);
    check_reg("pending dropped", ctx_addr(c, R_CFG_STATUS), 32'h0);
    write(ctx_addr(c, R_EGR_RSV), 32'(reserve_pages(2, 0)) | 32'h0004_0000);
    check_reg("light minimum taken", ctx_addr(c, R_EGR_RSV), 32'(reserve_pages(2, 0
              )) | 32'h0004_0000);
    check_reg("no event at the light minimum", ctx_addr(c, R_EVENT), 32'h0);
    expect_reserve_refused("one page short of the light mode", c, 32'(reserve_pages(2, 0) - 1),
                           32'(reserve_pages(2, 0)) | 32'h0004_0000);
    write(ctx_addr(c, R_EGR_RSV), 32'd3 | (32'(EGR_SHARED / 2) << 16));
  endtask

  // CTX_CMD with the bits of command (ENABLE, DRAIN, RESET), written while the
  // context is in state_at_write and moved to state_after right after the
  // write cycle. Every bit written reaches jmd_ctx in the cycle the write is
  // performed, whatever the state, because jmd_ctx judges it there.
  task automatic expect_commands(int c, logic [2:0] command, ctx_state_e state_at_write,
                                 ctx_state_e state_after);
    logic [2:0] seen;
    int         pulses;
    pulses = 0;
    ctx_state[c] <= state_at_write;
    while (!(s_awready && s_wready)) @(posedge clk);
    s_awvalid <= 1'b1;
    s_awaddr  <= ctx_addr(c, R_CTX_CMD);
    s_wvalid  <= 1'b1;
    s_wdata   <= 32'(command);
    s_wstrb   <= 4'hF;
    s_bready  <= 1'b1;
    @(posedge clk);
    s_awvalid <= 1'b0;
    s_wvalid  <= 1'b0;
    @(negedge clk);
    seen = {cmd_reset[c], cmd_drain[c], cmd_enable[c]};
    if (((cmd_enable | cmd_drain | cmd_reset) & ~(NUM_CTX'(1) << c)) != '0) begin
      error("CTX_CMD pulses on the wrong context");
    end
    @(posedge clk);
    ctx_state[c] <= state_after;
    repeat (6) begin
      @(negedge clk);
      if (cmd_enable != '0 || cmd_drain != '0 || cmd_reset != '0) begin
        pulses++;
      end
    end
    s_bready <= 1'b0;
    checks++;
    if (seen != command || pulses != 0) begin
      error($sformatf(
            "CTX_CMD %b written in %s, then %s: %b in the write cycle and %0d later pulses",
            command,
            state_at_write.name(),
            state_after.name(),
            seen,
            pulses
            ));
    end
  endtask

  // Events, interrupt, commands and statistics
  task automatic test_events();
    int c = int'(rng.below(NUM_CTX));

    write(ctx_addr(c, R_EVENT_EN), 32'hFFFF_FFFF);
    check_reg("EVENT_EN", ctx_addr(c, R_EVENT_EN), EVT_ALL);
    if (irq) begin
      error("interrupt without an event");
    end
    evt_fault[c] <= 1'b1;
    @(posedge clk);
    evt_fault[c] <= 1'b0;
    @(posedge clk);
    if (!irq) begin
      error("no interrupt for an enabled event");
    end
    check_reg("EVENT.FAULT", ctx_addr(c, R_EVENT), EVT_FAULT);
    check_reg("IRQ_STATUS", A_IRQ_STATUS, 32'(1) << c);
    write(ctx_addr(c, R_EVENT_EN), 32'h2);
    if (irq) begin
      error("interrupt from a disabled event");
    end
    check_reg("IRQ_STATUS masked", A_IRQ_STATUS, 32'h0);
    check_reg("EVENT kept while masked", ctx_addr(c, R_EVENT), EVT_FAULT);

    // W1C clears only the written bits, and a set in the same cycle wins
    evt_reset_done[c] <= 1'b1;
    @(posedge clk);
    evt_reset_done[c] <= 1'b0;
    check_reg("two events", ctx_addr(c, R_EVENT), EVT_FAULT | EVT_RESET_DONE);
    write_with_pulse(ctx_addr(c, R_EVENT), EVT_FAULT | EVT_RESET_DONE, PULSE_RESET_DONE, c);
    check_reg("hardware set wins over W1C", ctx_addr(c, R_EVENT), EVT_RESET_DONE);
    if (!irq) begin
      error("interrupt lost with RESET_DONE enabled and set");
    end
    write(ctx_addr(c, R_EVENT), EVT_RESET_DONE);
    check_reg("W1C", ctx_addr(c, R_EVENT), 32'h0);
    if (irq) begin
      error("interrupt after W1C");
    end
    write(ctx_addr(c, R_EVENT_EN), 32'h0);

    // Commands are one-cycle pulses in the write cycle, in every state
    for (int s = 0; s <= int'(CTX_FAULTED); s++) begin
      ctx_state[c] <= ctx_state_e'(s);
      @(posedge clk);
      expect_commands(c, 3'b111, ctx_state_e'(s), ctx_state_e'(s));
    end

    // The state changes right after the write cycle
    expect_commands(c, 3'b001, CTX_RESETTING, CTX_DISABLED);
    expect_commands(c, 3'b001, CTX_DISABLED, CTX_RESETTING);
    expect_commands(c, 3'b010, CTX_RUNNING, CTX_FAULTED);
    expect_commands(c, 3'b100, CTX_DRAINING, CTX_DISABLED);
    expect_commands(c, 3'b100, CTX_RESETTING, CTX_DISABLED);
    ctx_state[c] <= CTX_DISABLED;
    @(posedge clk);
    fork
      write(ctx_addr(c, R_STAT_CLR), 32'h1);
      begin
        int seen = 0;
        repeat (12) begin
          @(posedge clk);
          if (stat_clr != '0) begin
            seen++;
          end
        end
        if (seen != 1) begin
          error($sformatf("STAT_CLR pulsed for %0d cycles", seen));
        end
      end
    join

    // Status inputs
    for (int s = 0; s < STATS; s++) begin
      stat[c][s] <= 32'(rng.next());
    end
    ring_cons[c] <= 16'hBEEF;
    ctx_state[c] <= CTX_FAULTED;
    ctx_epoch[c] <= 4'hA;
    fault_cause[c] <= 5'b11010;
    quiesced <= 1'b1;
    @(posedge clk);
    for (int s = 0; s < STATS; s++) begin
      check_reg("STAT", ctx_addr(c, stat_offset(s)), stat[c][s]);
    end
    check_reg("RING_CONS", ctx_addr(c, R_RING_CONS), 32'hBEEF);
    check_reg("CTX_STATE", ctx_addr(c, R_CTX_STATE), 32'h0A04);
    check_reg("FAULT", ctx_addr(c, R_FAULT), 32'h1A);
    check_reg("STATUS with CTRL.QUIESCE clear", A_STATUS, 32'h0);
    write(A_CTRL, 32'hFFFF_FFFF);
    check_reg("CTRL", A_CTRL, 32'h1);
    check_reg("STATUS", A_STATUS, 32'h1);
    if (!quiesce) begin
      error("o_quiesce low with CTRL.QUIESCE set");
    end
    write(A_CTRL, 32'h0);

    // o_quiesce rises in the cycle the write is performed, one cycle before
    // BVALID, and falls with BVALID
    for (int value = 1; value >= 0; value--) begin
      fork
        write(A_CTRL, 32'(value));
        begin
          int change = -1;
          int response = -1;
          for (int t = 0; t < 12; t++) begin
            @(negedge clk);
            if (change < 0 && quiesce == logic'(value)) begin
              change = t;
            end
            if (response < 0 && s_bvalid) begin
              response = t;
            end
          end
          if (response < 0 || change != response - value) begin
            error($sformatf("o_quiesce became %0d in cycle %0d and BVALID rose in cycle %0d", value,
                            change, response));
          end
        end
      join
    end
    ring_cons[c] <= '0;
    ctx_state[c] <= CTX_DISABLED;
    ctx_epoch[c] <= '0;
    fault_cause[c] <= '0;
    quiesced <= 1'b0;
    @(posedge clk);
  endtask

  // Read and write accepted in the same cycle
  task automatic test_same_cycle();
    int          c = int'(rng.below(NUM_CTX));
    logic [31:0] data;

    write(ctx_addr(c, R_WEIGHT), 32'd5);
    write_and_read(ctx_addr(c, R_WEIGHT), 32'd9, ctx_addr(c, R_WEIGHT), data);
    expect_eq("read with a same-cycle write", data, 32'd5);
    check_reg("the write took effect", ctx_addr(c, R_WEIGHT), 32'd9);
    write(ctx_addr(c, R_WEIGHT), 32'd1);
  endtask

  // STATUS read together with a CTRL write returns the value from before the
  // write. i_quiesced follows o_quiesce here, as jmd_axi_rd gives it with no
  // read open, so STATUS must not rise in the cycle a setting write is
  // performed even though o_quiesce already does.
  task automatic test_quiesce_same_cycle();
    logic [31:0] data;
    quiesced_follows = 1'b1;
    write_and_read(A_CTRL, 32'h1, A_STATUS, data);
    expect_eq("STATUS read with the write that sets QUIESCE", data, 32'h0);
    check_reg("STATUS after the write that sets QUIESCE", A_STATUS, 32'h1);
    write_and_read(A_CTRL, 32'h1, A_STATUS, data);
    expect_eq("STATUS read with a write that keeps QUIESCE", data, 32'h1);
    write_and_read(A_CTRL, 32'h0, A_STATUS, data);
    expect_eq("STATUS read with the write that clears QUIESCE", data, 32'h1);
    check_reg("STATUS after the write that clears QUIESCE", A_STATUS, 32'h0);
    quiesced_follows = 1'b0;
  endtask

  initial begin
    rng = new(plusarg_seed(), 32'h0c5f);
    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    s_awvalid = 1'b0;
    s_awaddr = '0;
    s_wvalid = 1'b0;
    s_wdata = '0;
    s_wstrb = '0;
    s_bready = 1'b0;
    s_arvalid = 1'b0;
    s_araddr = '0;
    s_rready = 1'b0;
    quiesced = 1'b0;
    apr_free_pages = 8'(APR_SHARED);
    quiesced_follows = 1'b0;
    cfg_apply = '0;
    ctx_flush = '0;
    evt_fault = '0;
    evt_reset_done = '0;
    evt_drain_done = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      ring_cons[c]   = '0;
      ctx_state[c]   = CTX_DISABLED;
      ctx_epoch[c]   = '0;
      fault_cause[c] = '0;
      for (int s = 0; s < STATS; s++) begin
        stat[c][s] = '0;
      end
    end

    // Nothing is accepted in reset, everything in the first cycle after it
    s_awvalid = 1'b1;
    s_wvalid  = 1'b1;
    s_arvalid = 1'b1;
    s_awaddr  = ctx_addr(0, R_WEIGHT);
    s_wdata   = 32'd7;
    s_wstrb   = 4'hF;
    s_araddr  = A_ID;
    repeat (4) begin
      @(posedge clk);
      if (s_awready || s_wready || s_arready || s_bvalid || s_rvalid || irq) begin
        error("handshake during reset");
      end
    end
    rst_n <= 1'b1;
    @(posedge clk);
    if (!(s_awready && s_wready && s_arready)) begin
      error("not ready in the first cycle after reset");
    end
    s_awvalid <= 1'b0;
    s_wvalid  <= 1'b0;
    s_arvalid <= 1'b0;
    s_bready  <= 1'b1;
    s_rready  <= 1'b1;
    while (!s_rvalid) @(posedge clk);
    expect_eq("first read", s_rdata, 32'h4A4D4401);
    while (!s_bvalid) @(posedge clk);
    @(posedge clk);
    s_bready <= 1'b0;
    s_rready <= 1'b0;
    check_reg("first write", ctx_addr(0, R_WEIGHT), 32'd7);
    write(ctx_addr(0, R_WEIGHT), 32'd1);

    test_reset_values();
    test_rw_rules();
    test_commit();
    test_commit_races();
    test_reserve_pool();
    test_reserve_min();
    test_rate_bound();
    test_events();
    test_same_cycle();
    test_quiesce_same_cycle();

    $display("tb_csr: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 100) begin
      $display("PASS");
    end else begin
      $display("FAIL");
      $fatal(1);
    end
    $finish;
  end

endmodule
