// Random reset: held for the first cycles, then now and then in mid-traffic
module tb_formal_reset #(
    parameter int PERIOD = 1000
) (
    input  logic i_clk,
    output logic o_rst_n
);

  int hold;

  initial begin
    hold    = 3;
    o_rst_n = 1'b0;
  end

  always @(posedge i_clk) begin
    if (hold > 0) begin
      hold    <= hold - 1;
      o_rst_n <= 1'b0;
    end else if ($urandom_range(PERIOD - 1) == 0) begin
      hold    <= $urandom_range(1);
      o_rst_n <= 1'b0;
    end else begin
      o_rst_n <= 1'b1;
    end
  end

endmodule
