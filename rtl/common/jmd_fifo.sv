// Synchronous FIFO with valid/ready on both sides.
//
// Up to 4,096 bits of storage the entries are flops, and a pushed word can be
// popped in the next cycle. Larger FIFOs keep their entries in a jmd_ram_1r1w
// and prefetch into a two-entry output buffer, so a pushed word takes three
// cycles to reach the output while the pop rate stays one per cycle. o_count
// covers every entry held, including the ones still on their way to the
// output. Ready and valid are both low during reset.
module jmd_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push_valid,
    output logic               o_push_ready,
    input  logic [  WIDTH-1:0] i_push_data,
    output logic               o_pop_valid,
    input  logic               i_pop_ready,
    output logic [  WIDTH-1:0] o_pop_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam bit USE_RAM = DEPTH * WIDTH > FLOP_LIMIT_BITS;

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_r;

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("jmd_fifo DEPTH must be a power of two and at least 2");
  end

  // Occupancy
  assign o_push_ready = i_rst_n && (count_r != COUNT_W'(DEPTH));
  assign push = i_push_valid && o_push_ready;
  assign pop = o_pop_valid && i_pop_ready;
  assign count_nxt = count_r + COUNT_W'(push) - COUNT_W'(pop);
  assign o_count = count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r  <= '0;
      wr_ptr_r <= '0;
    end else begin
      count_r <= count_nxt;
      if (push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
    end
  end

  if (!USE_RAM) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (push) begin
        mem_r[wr_ptr_r] <= i_push_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_ptr_r <= '0;
      end else if (pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
    end

    assign o_pop_valid = i_rst_n && (count_r != '0);
    assign o_pop_data  = mem_r[rd_ptr_r];

  end else begin : g_ram
    localparam int BUFFER_DEPTH = 2;

    logic [COUNT_W-1:0] ram_count_r;
    logic [        1:0] buffer_count_r;
    logic [        1:0] buffer_count_nxt;
    logic               buffer_wr_r;
    logic               buffer_rd_r;
    logic [  WIDTH-1:0] buffer_r         [BUFFER_DEPTH];
    logic               fetch;
    logic               fetch_r;
    logic [  WIDTH-1:0] ram_rdata;

    // Prefetch
    // A fetch is issued only while the words in the buffer and in flight
    // leave room for its data, counting a pop in this cycle.
    assign fetch = (ram_count_r != '0) &&
        ((buffer_count_r + 2'(fetch_r) < 2'(BUFFER_DEPTH)) || pop);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ram_count_r <= '0;
        rd_ptr_r    <= '0;
        fetch_r     <= 1'b0;
      end else begin
        ram_count_r <= ram_count_r + COUNT_W'(push) - COUNT_W'(fetch);
        fetch_r     <= fetch;
        if (fetch) begin
          rd_ptr_r <= rd_ptr_r + 1'b1;
        end
      end
    end

    jmd_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (push),
        .i_waddr(wr_ptr_r),
        .i_wdata(i_push_data),
        .i_re   (fetch),
        .i_raddr(rd_ptr_r),
        .o_rdata(ram_rdata)
    );

    // Output buffer
    assign buffer_count_nxt = buffer_count_r + 2'(fetch_r) - 2'(pop);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        buffer_count_r <= '0;
        buffer_wr_r    <= 1'b0;
        buffer_rd_r    <= 1'b0;
      end else begin
        buffer_count_r <= buffer_count_nxt;
        if (fetch_r) begin
          buffer_wr_r <= !buffer_wr_r;
        end
        if (pop) begin
          buffer_rd_r <= !buffer_rd_r;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (fetch_r) begin
        buffer_r[buffer_wr_r] <= ram_rdata;
      end
    end

    assign o_pop_valid = i_rst_n && (buffer_count_r != '0);
    assign o_pop_data  = buffer_r[buffer_rd_r];

`ifndef SYNTHESIS
    a_buffer_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) buffer_count_r <= 2'(BUFFER_DEPTH));
    a_fetch_nonempty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch |-> ram_count_r != '0);
    a_count_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r == ram_count_r + COUNT_W'(fetch_r) + COUNT_W'(buffer_count_r));
`endif
  end

`ifndef SYNTHESIS
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r < COUNT_W'(DEPTH));
  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
`endif

endmodule
