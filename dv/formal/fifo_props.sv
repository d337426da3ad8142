// Formal harness of jmd_fifo
module fifo_props #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push_valid,
    input logic [WIDTH-1:0] i_push_data,
    input logic             i_pop_ready,
    input logic             i_mark_first,
    input logic             i_mark_second
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam bit USE_RAM = DEPTH * WIDTH > 4096;
  localparam int RAM_LATENCY = 3;

  logic               init_r = 1'b1;
  logic               push_ready;
  logic               pop_valid;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;
  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] model_count_r;
  logic [        1:0] stall_r;
  logic               first_held_r;
  logic [COUNT_W-1:0] first_ahead_r;
  logic [  WIDTH-1:0] first_data_r;
  logic               second_held_r;
  logic [COUNT_W-1:0] second_ahead_r;
  logic [  WIDTH-1:0] second_data_r;

  jmd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push_valid),
      .o_push_ready(push_ready),
      .i_push_data (i_push_data),
      .o_pop_valid (pop_valid),
      .i_pop_ready (i_pop_ready),
      .o_pop_data  (pop_data),
      .o_count     (count)
  );

  // Reset in the first cycle
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Reference occupancy
  assign push = i_push_valid && push_ready;
  assign pop  = pop_valid && i_pop_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_count_r <= '0;
      stall_r       <= '0;
    end else begin
      model_count_r <= model_count_r + COUNT_W'(push) - COUNT_W'(pop);
      if (model_count_r != '0 && !pop_valid) begin
        stall_r <= (stall_r == 2'd3) ? stall_r : stall_r + 1'b1;
      end else begin
        stall_r <= '0;
      end
    end
  end

  // Marked words
  // Any push can be marked as the first word, and a later one as the second
  // while the first is still queued. Each one records how many words are ahead
  // of it and must be at the head, unchanged, once they have all left.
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

  // Stored words of the RAM build
  // Induction needs the place of each marked word spelled out. The output
  // buffer holds the head words, one word can be on its way out of the RAM,
  // and the rest sit in the RAM from the read pointer on.
  if (USE_RAM) begin : g_ram_helpers
    localparam int PTR_W = $clog2(DEPTH);

    logic [1:0] buffered;
    logic       in_flight;

    assign buffered  = u_fifo.g_ram.buffer_count_r;
    assign in_flight = u_fifo.g_ram.fetch_r;

    function automatic logic [WIDTH-1:0] word_at(input logic [COUNT_W-1:0] ahead);
      logic [COUNT_W-1:0] ram_offset;
      ram_offset = ahead - COUNT_W'(buffered) - COUNT_W'(in_flight);
      if (ahead < COUNT_W'(buffered)) begin
        return u_fifo.g_ram.buffer_r[u_fifo.g_ram.buffer_rd_r^ahead[0]];
      end else if (ahead == COUNT_W'(buffered) && in_flight) begin
        return u_fifo.g_ram.ram_rdata;
      end
      return u_fifo.g_ram.u_ram.g_flops.mem_r[u_fifo.rd_ptr_r+PTR_W'(ram_offset)];
    endfunction

    always_comb begin
      if (i_rst_n) begin
        h_count_range : assert (model_count_r <= COUNT_W'(DEPTH));
        h_ram_range : assert (u_fifo.g_ram.ram_count_r <= COUNT_W'(DEPTH));
        h_count_sum :
        assert (int'(count) == int'(u_fifo.g_ram.ram_count_r) + int'(in_flight) + int'(buffered));
        h_buffer_room : assert (int'(in_flight) + int'(buffered) <= 2);
        h_stall_range : assert (stall_r <= 2'(RAM_LATENCY - 1));
        h_stall_fetch : assert (!(stall_r != '0 && model_count_r != '0 && !pop_valid) || in_flight);
        h_buffer_pointers :
        assert (u_fifo.g_ram.buffer_wr_r == (u_fifo.g_ram.buffer_rd_r ^ buffered[0]));
        h_ram_pointers :
        assert (u_fifo.wr_ptr_r == u_fifo.rd_ptr_r + PTR_W'(u_fifo.g_ram.ram_count_r));
        h_first_queued : assert (!first_held_r || first_ahead_r < model_count_r);
        h_second_queued : assert (!second_held_r || second_ahead_r < model_count_r);
        h_first_stored : assert (!first_held_r || word_at(first_ahead_r) == first_data_r);
        h_second_stored : assert (!second_held_r || word_at(second_ahead_r) == second_data_r);
      end
    end
  end

  // Properties
  always_comb begin
    if (i_rst_n) begin
      p_count : assert (count == model_count_r);
      p_full : assert (push_ready == (model_count_r != COUNT_W'(DEPTH)));
      p_first_word :
      assert (!(first_held_r && first_ahead_r == '0 && pop_valid) || pop_data == first_data_r);
      p_second_word :
      assert (!(second_held_r && second_ahead_r == '0 && pop_valid) || pop_data == second_data_r);
      if (USE_RAM) begin
        p_valid_held : assert (!pop_valid || model_count_r != '0);
        p_valid_latency :
        assert (!(stall_r == 2'(RAM_LATENCY - 1) && model_count_r != '0 && !pop_valid));
      end else begin
        p_empty : assert (pop_valid == (model_count_r != '0));
      end
    end
  end

endmodule
