// jmd_bitonic_merge on random sorted lists, checked by merge_sva
module tb_formal_merge #(
    parameter int N          = 4,
    parameter int KEEP       = 8,
    parameter int LAYER_BASE = 0,
    parameter bit REG_LAST   = 1'b1
) (
    input  logic i_clk,
    output int   o_checked
);

  localparam int KEY_W = 5;
  localparam int WIDTH = 7;
  localparam int LAYERS_PER_REG = 3;
  localparam int LAYERS = 1 + $clog2(N);

  function automatic int register_count();
    register_count = 0;
    for (int l = 0; l < LAYERS; l++) begin
      if ((LAYER_BASE + l + 1) % LAYERS_PER_REG == 0 || (REG_LAST && l == LAYERS - 1)) begin
        register_count++;
      end
    end
  endfunction

  localparam int LATENCY = register_count();

  logic [   N-1:0][WIDTH-1:0] list_a;
  logic [   N-1:0][WIDTH-1:0] list_b;
  logic [KEEP-1:0][WIDTH-1:0] merged;
  logic                       check;
  int                         cycle;

  jmd_bitonic_merge #(
      .N             (N),
      .KEEP          (KEEP),
      .WIDTH         (WIDTH),
      .KEY_W         (KEY_W),
      .LAYER_BASE    (LAYER_BASE),
      .LAYERS_PER_REG(LAYERS_PER_REG),
      .REG_LAST      (REG_LAST)
  ) u_merge (
      .i_clk (i_clk),
      .i_a   (list_a),
      .i_b   (list_b),
      .o_list(merged)
  );

  merge_sva #(
      .N      (N),
      .KEEP   (KEEP),
      .KEY_W  (KEY_W),
      .WIDTH  (WIDTH),
      .LATENCY(LATENCY)
  ) u_sva (
      .i_clk  (i_clk),
      .i_check(check),
      .i_a    (list_a),
      .i_b    (list_b),
      .i_list (merged)
  );

  // Two ascending lists with unique keys, drawn from a shuffled key range
  task automatic draw(output logic [N-1:0][WIDTH-1:0] a, output logic [N-1:0][WIDTH-1:0] b);
    logic [KEY_W-1:0] keys[1 << KEY_W];
    logic [KEY_W-1:0] picked[2*N];
    logic [KEY_W-1:0] swap;

    for (int i = 0; i < (1 << KEY_W); i++) begin
      keys[i] = KEY_W'(i);
    end
    for (int i = (1 << KEY_W) - 1; i > 0; i--) begin
      logic [KEY_W-1:0] j;
      j = KEY_W'($urandom_range(i));
      swap = keys[i];
      keys[i] = keys[j];
      keys[j] = swap;
    end
    for (int i = 0; i < 2 * N; i++) begin
      picked[i] = keys[i];
    end
    for (int half = 0; half < 2; half++) begin
      for (int i = 1; i < N; i++) begin
        for (int j = i; j > 0 && picked[half*N+j-1] > picked[half*N+j]; j--) begin
          swap = picked[half*N+j];
          picked[half*N+j] = picked[half*N+j-1];
          picked[half*N+j-1] = swap;
        end
      end
    end
    for (int i = 0; i < N; i++) begin
      a[i] = {picked[i], (WIDTH - KEY_W)'($urandom)};
      b[i] = {picked[N+i], (WIDTH - KEY_W)'($urandom)};
    end
  endtask

  initial begin
    draw(list_a, list_b);
    cycle = 0;
    o_checked = 0;
  end

  always @(posedge i_clk) begin
    logic [N-1:0][WIDTH-1:0] next_a;
    logic [N-1:0][WIDTH-1:0] next_b;

    draw(next_a, next_b);
    list_a <= next_a;
    list_b <= next_b;
    cycle  <= cycle + 1;
    if (check) begin
      o_checked <= o_checked + 1;
    end
  end

  assign check = cycle >= LATENCY;

endmodule
