// jmd_fifo under random traffic, checked by fifo_sva
module tb_formal_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic i_clk,
    output int   o_marked,
    output int   o_full
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               rst_n;
  logic               push_valid;
  logic               push_ready;
  logic [  WIDTH-1:0] push_data;
  logic               pop_valid;
  logic               pop_ready;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;
  logic               mark_first;
  logic               mark_second;
  int                 push_percent;
  int                 pop_percent;

  tb_formal_reset u_reset (
      .i_clk  (i_clk),
      .o_rst_n(rst_n)
  );

  jmd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push_valid(push_valid),
      .o_push_ready(push_ready),
      .i_push_data (push_data),
      .o_pop_valid (pop_valid),
      .i_pop_ready (pop_ready),
      .o_pop_data  (pop_data),
      .o_count     (count)
  );

  fifo_sva #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_sva (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_push_valid (push_valid),
      .i_push_ready (push_ready),
      .i_push_data  (push_data),
      .i_pop_valid  (pop_valid),
      .i_pop_ready  (pop_ready),
      .i_pop_data   (pop_data),
      .i_count      (count),
      .i_mark_first (mark_first),
      .i_mark_second(mark_second)
  );

  // Stimulus
  // Fill, drain and balanced phases take turns so that full, empty and every
  // position of a marked word come up.
  initial begin
    push_valid   = 1'b0;
    pop_ready    = 1'b0;
    push_data    = '0;
    mark_first   = 1'b0;
    mark_second  = 1'b0;
    o_marked     = 0;
    o_full       = 0;
    push_percent = 50;
    pop_percent  = 50;
  end

  always @(posedge i_clk) begin
    if ($urandom_range(63) == 0) begin
      push_percent <= 10 + 20 * $urandom_range(4);
      pop_percent  <= 10 + 20 * $urandom_range(4);
    end
    push_valid  <= $urandom_range(99) < push_percent;
    pop_ready   <= $urandom_range(99) < pop_percent;
    mark_first  <= $urandom_range(3) == 0;
    mark_second <= $urandom_range(3) == 0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      push_data[bit_index+:32] <= $urandom;
    end
  end

  // Coverage of the checks
  always @(posedge i_clk) begin
    if (rst_n && pop_valid && pop_ready && u_sva.second_held_r && u_sva.second_ahead_r == '0) begin
      o_marked <= o_marked + 1;
    end
    if (rst_n && !push_ready) begin
      o_full <= o_full + 1;
    end
  end

endmodule
