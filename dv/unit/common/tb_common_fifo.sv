// jmd_fifo checker against a queue model
module tb_common_fifo #(
    parameter int    WIDTH  = 8,
    parameter int    DEPTH  = 4,
    parameter int    CYCLES = 20000,
    parameter string NAME   = "fifo"
) (
    input logic i_clk
);
  timeunit 1ns; timeprecision 10ps;

  import tb_common_pkg::*;

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam bit RAM_BACKED = DEPTH * WIDTH > 4096;
  localparam int RAM_LATENCY = 3;
  localparam int THROUGHPUT_CYCLES = 500;

  logic               rst_n;
  logic               push_valid;
  logic               push_ready;
  logic [  WIDTH-1:0] push_data;
  logic               pop_valid;
  logic               pop_ready;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  jmd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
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

  tb_random                rng;
  logic        [WIDTH-1:0] model            [$];
  int unsigned             errors;
  bit          [     63:0] signature;
  int unsigned             pushes;
  int unsigned             pops;
  int unsigned             stalled;
  int unsigned             burst_pops;
  int unsigned             consumer_percent;

  function automatic void error(string text);
    if (errors < 10) begin
      $display("FAIL %s: %s at %0t", NAME, text, $time);
    end
    errors++;
  endfunction

  // Reset, checking that nothing is offered or accepted meanwhile
  task automatic apply_reset(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      push_valid = rng.chance(50);
      push_data  = tb_word#(WIDTH)::random(rng);
      pop_ready  = rng.chance(50);
      @(negedge i_clk);
      if (push_ready || pop_valid) begin
        error("ready or valid during reset");
      end
    end
    model.delete();
    stalled = 0;
    rst_n   = 1'b1;
    #0.5;
  endtask

  // One cycle: check the outputs, drive new inputs and predict the handshakes
  task automatic step(int unsigned push_percent, int unsigned pop_percent);
    if (count != COUNT_W'(model.size())) begin
      error($sformatf("count %0d, model holds %0d", count, model.size()));
    end
    if (push_ready != (model.size() < DEPTH)) begin
      error($sformatf("push_ready %0b with %0d held", push_ready, model.size()));
    end
    if (pop_valid && model.size() == 0) begin
      error("pop_valid while empty");
    end
    if (!RAM_BACKED && pop_valid != (model.size() != 0)) begin
      error("pop_valid does not follow the count");
    end
    if (pop_valid && model.size() != 0 && pop_data != model[0]) begin
      error($sformatf("pop data %h, expected %h", pop_data, model[0]));
    end
    stalled = (model.size() != 0 && !pop_valid) ? stalled + 1 : 0;
    if (stalled > RAM_LATENCY) begin
      error("head entry not shown within the latency");
    end

    push_valid = rng.chance(push_percent);
    push_data  = tb_word#(WIDTH)::random(rng);
    pop_ready  = rng.chance(pop_percent);
    if (pop_valid && pop_ready) begin
      signature = {signature[62:0], signature[63]} ^ 64'(pop_data);
      void'(model.pop_front());
      pops++;
    end
    if (push_valid && push_ready) begin
      model.push_back(push_data);
      pushes++;
    end
    @(negedge i_clk);
  endtask

  initial begin
    rng        = new(plusarg_seed(), 32'h100 + DEPTH * 7 + WIDTH);
    errors     = 0;
    signature  = '0;
    pushes     = 0;
    pops       = 0;
    rst_n      = 1'b0;
    push_valid = 1'b0;
    pop_ready  = 1'b0;
    push_data  = '0;
    @(negedge i_clk);
    apply_reset(3);

    // Mixed traffic, pushing from the first cycle after reset
    repeat (CYCLES / 4) step(50, 50);

    // Mostly full
    repeat (CYCLES / 4) step(90, 30);

    // Reset in mid-traffic
    apply_reset(2);

    // Mostly empty
    repeat (CYCLES / 4) step(30, 90);

    // Full rate both sides
    burst_pops = pops;
    repeat (THROUGHPUT_CYCLES) step(100, 100);
    burst_pops = pops - burst_pops;
    if (burst_pops < THROUGHPUT_CYCLES - RAM_LATENCY) begin
      error($sformatf("%0d pops in %0d cycles at full rate", burst_pops, THROUGHPUT_CYCLES));
    end

    // Bursty consumer, then drain
    for (int i = 0; i < CYCLES / 4; i++) begin
      if (i % 16 == 0) begin
        consumer_percent = rng.chance(50) ? 95 : 5;
      end
      step(60, consumer_percent);
    end
    repeat (DEPTH + 2 * RAM_LATENCY) step(0, 100);
    if (model.size() != 0 || count != 0) begin
      error("not empty after the drain");
    end
    if (pushes < CYCLES / 4) begin
      error($sformatf("only %0d pushes", pushes));
    end
    finish_check(NAME, errors, signature);
  end

endmodule
