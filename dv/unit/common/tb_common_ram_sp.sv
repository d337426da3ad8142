// jmd_ram_sp checker against an array model
module tb_common_ram_sp #(
    parameter int    DEPTH  = 16,
    parameter int    WIDTH  = 8,
    parameter int    CYCLES = 20000,
    parameter string NAME   = "ram_sp"
) (
    input logic i_clk
);
  timeunit 1ns; timeprecision 10ps;

  import tb_common_pkg::*;

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  jmd_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  tb_random                rng;
  logic        [WIDTH-1:0] model        [DEPTH];
  logic        [WIDTH-1:0] expected;
  bit                      read_pending;
  bit                      have_read;
  int unsigned             errors;
  int unsigned             reads;
  bit          [     63:0] signature;

  function automatic void error(string text);
    if (errors < 10) begin
      $display("FAIL %s: %s at %0t", NAME, text, $time);
    end
    errors++;
  endfunction

  // One cycle: check the read data or its hold, then drive the next access
  task automatic step(int unsigned en_percent, int unsigned write_percent);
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

    en = rng.chance(en_percent);
    we = rng.chance(write_percent);
    addr = ADDR_W'(rng.below(DEPTH));
    wdata = tb_word#(WIDTH)::random(rng);
    read_pending = en && !we;
    if (en && we) begin
      model[addr] = wdata;
    end else if (en) begin
      expected = model[addr];
    end
    @(negedge i_clk);
  endtask

  initial begin
    rng          = new(plusarg_seed(), 32'h400 + DEPTH * 3 + WIDTH);
    errors       = 0;
    reads        = 0;
    signature    = '0;
    read_pending = 1'b0;
    have_read    = 1'b0;
    en           = 1'b0;
    we           = 1'b0;
    addr         = '0;
    wdata        = '0;
    @(negedge i_clk);

    // Fill
    for (int i = 0; i < DEPTH; i++) begin
      en = 1'b1;
      we = 1'b1;
      addr = ADDR_W'(i);
      wdata = tb_word#(WIDTH)::random(rng);
      model[i] = wdata;
      @(negedge i_clk);
    end

    repeat (CYCLES / 2) step(70, 50);
    repeat (CYCLES / 2) step(95, 20);
    if (reads < CYCLES / 4) begin
      error($sformatf("only %0d reads", reads));
    end
    finish_check(NAME, errors, signature);
  end

endmodule
