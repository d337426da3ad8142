// Concurrent assertions of the jmd_fifo formal properties
module fifo_sva #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_push_valid,
    input logic               i_push_ready,
    input logic [  WIDTH-1:0] i_push_data,
    input logic               i_pop_valid,
    input logic               i_pop_ready,
    input logic [  WIDTH-1:0] i_pop_data,
    input logic [COUNT_W-1:0] i_count,
    input logic               i_mark_first,
    input logic               i_mark_second
);

  localparam bit USE_RAM = DEPTH * WIDTH > 4096;
  localparam int RAM_LATENCY = 3;

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] model_count_r;
  logic               first_held_r;
  logic [COUNT_W-1:0] first_ahead_r;
  logic [  WIDTH-1:0] first_data_r;
  logic               second_held_r;
  logic [COUNT_W-1:0] second_ahead_r;
  logic [  WIDTH-1:0] second_data_r;

  // Reference occupancy
  assign push = i_push_valid && i_push_ready;
  assign pop  = i_pop_valid && i_pop_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_count_r <= '0;
    end else begin
      model_count_r <= model_count_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Marked words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_held_r  <= 1'b0;
      second_held_r <= 1'b0;
    end else begin
      if (first_held_r) begin
        if (pop && first_ahead_r == '0) begin
          first_held_r <= 1'b0;
        end else if (pop) begin
          first_ahead_r <= first_ahead_r - 1'b1;
        end
      end else if (push && i_mark_first) begin
        first_held_r  <= 1'b1;
        first_ahead_r <= model_count_r - COUNT_W'(pop);
        first_data_r  <= i_push_data;
      end

      if (second_held_r) begin
        if (pop && second_ahead_r == '0) begin
          second_held_r <= 1'b0;
        end else if (pop) begin
          second_ahead_r <= second_ahead_r - 1'b1;
        end
      end else if (push && i_mark_second && first_held_r) begin
        second_held_r  <= 1'b1;
        second_ahead_r <= model_count_r - COUNT_W'(pop);
        second_data_r  <= i_push_data;
      end
    end
  end

  // Properties
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count == model_count_r);
  a_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push_ready == (model_count_r != COUNT_W'(DEPTH)));
  a_first_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_held_r && first_ahead_r == '0 && i_pop_valid |-> i_pop_data == first_data_r);
  a_second_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      second_held_r && second_ahead_r == '0 && i_pop_valid |-> i_pop_data == second_data_r);

  if (USE_RAM) begin : g_ram
    a_valid_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_valid |-> model_count_r != '0);
    a_valid_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (model_count_r != '0 && !i_pop_valid) [* RAM_LATENCY - 1] |=> i_pop_valid);
  end else begin : g_flops
    a_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_valid == (model_count_r != '0));
  end

endmodule
