// Page pools and credit accounting of jmd_ingress and jmd_egress
module tb_pool;
  timeunit 1ns; timeprecision 10ps;

  localparam int CYCLES = 60000;
  localparam int LIMIT = 3 * CYCLES;

  logic clk;
  logic ingress_done;
  logic egress_done;
  int   ingress_errors;
  int   egress_errors;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = !clk;
  end

  tb_pool_ingress #(
      .CYCLES(CYCLES)
  ) u_ingress (
      .i_clk   (clk),
      .o_done  (ingress_done),
      .o_errors(ingress_errors)
  );

  tb_pool_egress #(
      .CYCLES(CYCLES)
  ) u_egress (
      .i_clk   (clk),
      .o_done  (egress_done),
      .o_errors(egress_errors)
  );

  initial begin
    repeat (2) @(posedge clk);
    fork
      wait (ingress_done && egress_done);
      begin
        repeat (LIMIT) @(posedge clk);
        $fatal(1, "FAIL pool: time-out after %0d cycles", LIMIT);
      end
    join_any
    if (ingress_errors == 0 && egress_errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL pool: %0d ingress and %0d egress errors", ingress_errors, egress_errors);
    end
    $finish;
  end

endmodule
