// jmd_ram_1r1w checker against an array model
module tb_common_ram_1r1w #(
    parameter int    DEPTH  = 16,
    parameter int    WIDTH  = 8,
    parameter int    CYCLES = 20000,
    parameter string NAME   = "ram_1r1w"
) (
    input logic i_clk
);
  timeunit 1ns; timeprecision 10ps;

  import tb_common_pkg::*;

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  jmd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  tb_random                rng;
  logic        [WIDTH-1:0] model        [DEPTH];
  logic        [WIDTH-1:0] expected;
  bit                      read_pending;
  bit                      have_read;
  int unsigned             errors;
  int unsigned             reads;
  int unsigned             collisions;
  bit          [     63:0] signature;

  function automatic void error(string text);
    if (errors < 10) begin
      $display("FAIL %s: %s at %0t", NAME, text, $time);
    end
    errors++;
  endfunction

  // One cycle: check the read data or its hold, then drive the next access.
  // A read of the word being written expects the old data.
  task automatic step(int unsigned write_percent, int unsigned read_percent);
    if (read_pending || have_read) begin
      if (read_pending && rdata != expected) begin
        error($sformatf("read %h, expected %h", rdata, expected));
      end else if (rdata != expected) begin
        error($sformatf("held data %h, expected %h", rdata, expected));
      end
      if (read_pending) begin
        reads++;
        signature = {signature[62:0], signature[63]} ^ 64'(rdata);
      end
      have_read = 1'b1;
    end

    we = rng.chance(write_percent);
    waddr = ADDR_W'(rng.below(DEPTH));
    wdata = tb_word#(WIDTH)::random(rng);
    re = rng.chance(read_percent);
    raddr = rng.chance(25) ? waddr : ADDR_W'(rng.below(DEPTH));
    read_pending = re;
    if (re) begin
      expected = model[raddr];
      if (we && raddr == waddr) begin
        collisions++;
      end
    end
    if (we) begin
      model[waddr] = wdata;
    end
    @(negedge i_clk);
  endtask

  initial begin
    rng          = new(plusarg_seed(), 32'h500 + DEPTH * 3 + WIDTH);
    errors       = 0;
    reads        = 0;
    collisions   = 0;
    signature    = '0;
    read_pending = 1'b0;
    have_read    = 1'b0;
    we           = 1'b0;
    re           = 1'b0;
    waddr        = '0;
    raddr        = '0;
    wdata        = '0;
    @(negedge i_clk);

    // Fill
    for (int i = 0; i < DEPTH; i++) begin
      we = 1'b1;
      waddr = ADDR_W'(i);
      wdata = tb_word#(WIDTH)::random(rng);
      model[i] = wdata;
      @(negedge i_clk);
    end
    we = 1'b0;

    repeat (CYCLES / 2) step(60, 60);
    repeat (CYCLES / 2) step(90, 90);
    if (reads < CYCLES / 2 || collisions < CYCLES / 20) begin
      error($sformatf("only %0d reads and %0d collisions", reads, collisions));
    end
    finish_check(NAME, errors, signature);
  end

endmodule
