// Pipelined adder tree, one pairwise addition level per register stage.
module jmd_sqrd_tree #(
    parameter  int N      = jmd_pkg::NT_MAX,
    parameter  int W      = jmd_pkg::QR_ACC_W,
    localparam int LEVELS = $clog2(N)
) (
    input  logic                i_clk,
    input  logic signed [W-1:0] i_in [N],
    output logic signed [W-1:0] o_sum
);

  if (N != (1 << LEVELS) || N < 2) begin : g_bad_size
    $error("jmd_sqrd_tree N must be a power of two of at least 2");
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int WIDTH = N >> level;
    logic signed [W-1:0] sum_r[WIDTH];

    for (genvar node = 0; node < WIDTH; node++) begin : g_node
      if (level == 1) begin : g_leaf
        always_ff @(posedge i_clk) begin
          sum_r[node] <= i_in[2*node] + i_in[2*node+1];
        end
      end else begin : g_inner
        always_ff @(posedge i_clk) begin
          sum_r[node] <= g_level[level-1].sum_r[2*node] + g_level[level-1].sum_r[2*node+1];
        end
      end
    end
  end

  assign o_sum = g_level[LEVELS].sum_r[0];

endmodule
