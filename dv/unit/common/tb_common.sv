// Self-checking testbench for the common modules
module tb_common;
  timeunit 1ns; timeprecision 10ps;

  import tb_common_pkg::*;

  localparam int CHECKS = 24;
  localparam int TIMEOUT_CYCLES = 200000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = !clk;
  end

  // FIFOs, flop and RAM backed
  tb_common_fifo #(
      .WIDTH(8),
      .DEPTH(4),
      .NAME ("fifo_4x8")
  ) u_fifo_4x8 (
      .i_clk(clk)
  );
  tb_common_fifo #(
      .WIDTH(16),
      .DEPTH(16),
      .NAME ("fifo_16x16")
  ) u_fifo_16x16 (
      .i_clk(clk)
  );
  tb_common_fifo #(
      .WIDTH(72),
      .DEPTH(128),
      .NAME ("fifo_128x72")
  ) u_fifo_128x72 (
      .i_clk(clk)
  );
  tb_common_fifo #(
      .WIDTH(40),
      .DEPTH(256),
      .NAME ("fifo_256x40")
  ) u_fifo_256x40 (
      .i_clk(clk)
  );

  // Arbiters
  tb_common_rr_arb #(
      .N   (1),
      .NAME("rr_arb_1")
  ) u_rr_arb_1 (
      .i_clk(clk)
  );
  tb_common_rr_arb #(
      .N   (5),
      .NAME("rr_arb_5")
  ) u_rr_arb_5 (
      .i_clk(clk)
  );
  tb_common_rr_arb #(
      .N   (16),
      .NAME("rr_arb_16")
  ) u_rr_arb_16 (
      .i_clk(clk)
  );

  // Complex multipliers
  tb_common_cmul #(
      .A_W   (16),
      .B_W   (16),
      .CONJ_A(1'b0),
      .PIPE  (2),
      .NAME  ("cmul_16x16")
  ) u_cmul_16x16 (
      .i_clk(clk)
  );
  tb_common_cmul #(
      .A_W   (16),
      .B_W   (12),
      .CONJ_A(1'b1),
      .PIPE  (2),
      .NAME  ("cmul_conj_16x12")
  ) u_cmul_conj_16x12 (
      .i_clk(clk)
  );
  tb_common_cmul #(
      .A_W   (18),
      .B_W   (16),
      .CONJ_A(1'b1),
      .PIPE  (3),
      .NAME  ("cmul_conj_18x16_pipe3")
  ) u_cmul_conj_18x16_pipe3 (
      .i_clk(clk)
  );
  tb_common_cmul #(
      .A_W   (9),
      .B_W   (7),
      .CONJ_A(1'b0),
      .PIPE  (3),
      .NAME  ("cmul_9x7_pipe3")
  ) u_cmul_9x7_pipe3 (
      .i_clk(clk)
  );

  // One-port RAMs, shaped to pick different macros under JMD_ASAP7
  tb_common_ram_sp #(
      .DEPTH(16),
      .WIDTH(8),
      .NAME ("ram_sp_16x8")
  ) u_ram_sp_16x8 (
      .i_clk(clk)
  );
  tb_common_ram_sp #(
      .DEPTH(600),
      .WIDTH(300),
      .NAME ("ram_sp_600x300")
  ) u_ram_sp_600x300 (
      .i_clk(clk)
  );
  tb_common_ram_sp #(
      .DEPTH(3000),
      .WIDTH(24),
      .NAME ("ram_sp_3000x24")
  ) u_ram_sp_3000x24 (
      .i_clk(clk)
  );
  tb_common_ram_sp #(
      .DEPTH(64),
      .WIDTH(200),
      .NAME ("ram_sp_64x200")
  ) u_ram_sp_64x200 (
      .i_clk(clk)
  );
  tb_common_ram_sp #(
      .DEPTH(256),
      .WIDTH(64),
      .NAME ("ram_sp_256x64")
  ) u_ram_sp_256x64 (
      .i_clk(clk)
  );
  tb_common_ram_sp #(
      .DEPTH(512),
      .WIDTH(30),
      .NAME ("ram_sp_512x30")
  ) u_ram_sp_512x30 (
      .i_clk(clk)
  );
  tb_common_ram_sp #(
      .DEPTH(200),
      .WIDTH(34),
      .NAME ("ram_sp_200x34")
  ) u_ram_sp_200x34 (
      .i_clk(clk)
  );
  tb_common_ram_sp #(
      .DEPTH(64),
      .WIDTH(70),
      .NAME ("ram_sp_64x70")
  ) u_ram_sp_64x70 (
      .i_clk(clk)
  );
  tb_common_ram_sp #(
      .DEPTH(64),
      .WIDTH(84),
      .NAME ("ram_sp_64x84")
  ) u_ram_sp_64x84 (
      .i_clk(clk)
  );

  // Two-port RAMs
  tb_common_ram_1r1w #(
      .DEPTH(16),
      .WIDTH(8),
      .NAME ("ram_1r1w_16x8")
  ) u_ram_1r1w_16x8 (
      .i_clk(clk)
  );
  tb_common_ram_1r1w #(
      .DEPTH(200),
      .WIDTH(70),
      .NAME ("ram_1r1w_200x70")
  ) u_ram_1r1w_200x70 (
      .i_clk(clk)
  );
  tb_common_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(90),
      .NAME ("ram_1r1w_64x90")
  ) u_ram_1r1w_64x90 (
      .i_clk(clk)
  );
  tb_common_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(138),
      .NAME ("ram_1r1w_32x138")
  ) u_ram_1r1w_32x138 (
      .i_clk(clk)
  );

  initial begin
    for (int cycle = 0; cycle < TIMEOUT_CYCLES && checks_finished < CHECKS; cycle++) begin
      @(posedge clk);
    end
    if (checks_finished != CHECKS) begin
      $fatal(1, "FAIL: %0d of %0d checks finished before the time-out", checks_finished, CHECKS);
    end
    if (total_errors != 0) begin
      $fatal(1, "FAIL: %0d errors", total_errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
