// Bitonic merge of two ascending lists of N records into the KEEP smallest.
//
// The first layer compares a[i] with b[N-1-i], which leaves two bitonic halves
// (only the lower one when KEEP is N), and log2(N) half-cleaner layers sort
// them. Keys must be unique. A register follows every layer whose count from
// the start of the enclosing pipeline (LAYER_BASE plus its own index plus one)
// is a multiple of LAYERS_PER_REG, and the last layer when REG_LAST is set.
module jmd_bitonic_merge #(
    parameter int N              = 8,
    parameter int KEEP           = 16,
    parameter int WIDTH          = 34,
    parameter int KEY_W          = 30,
    parameter int LAYER_BASE     = 0,
    parameter int LAYERS_PER_REG = 3,
    parameter bit REG_LAST       = 1'b1
) (
    input  logic                       i_clk,
    input  logic [   N-1:0][WIDTH-1:0] i_a,
    input  logic [   N-1:0][WIDTH-1:0] i_b,
    output logic [KEEP-1:0][WIDTH-1:0] o_list
);

  localparam int LAYERS = 1 + $clog2(N);

  if (N < 2 || (N & (N - 1)) != 0 || (KEEP != N && KEEP != 2 * N)) begin : g_bad_size
    $error("jmd_bitonic_merge needs N a power of two and KEEP equal to N or 2N");
  end

  for (genvar l = 0; l < LAYERS; l++) begin : g_layer
    logic [KEEP-1:0][WIDTH-1:0] comb;
    logic [KEEP-1:0][WIDTH-1:0] q;

    // Flip layer
    if (l == 0) begin : g_flip
      for (genvar i = 0; i < N; i++) begin : g_pair
        if (KEEP == 2 * N) begin : g_both
          jmd_merge_cell #(
              .WIDTH(WIDTH),
              .KEY_W(KEY_W)
          ) u_cell (
              .i_a (i_a[i]),
              .i_b (i_b[N-1-i]),
              .o_lo(comb[i]),
              .o_hi(comb[2*N-1-i])
          );
        end else begin : g_min
          assign comb[i] = (i_a[i][WIDTH-1-:KEY_W] > i_b[N-1-i][WIDTH-1-:KEY_W]) ?
              i_b[N-1-i] : i_a[i];
        end
      end

      // Half cleaners
    end else begin : g_clean
      localparam int DIST = N >> l;

      for (genvar i = 0; i < KEEP; i++) begin : g_pair
        if ((i & DIST) == 0) begin : g_cell
          jmd_merge_cell #(
              .WIDTH(WIDTH),
              .KEY_W(KEY_W)
          ) u_cell (
              .i_a (g_layer[l-1].q[i]),
              .i_b (g_layer[l-1].q[i+DIST]),
              .o_lo(comb[i]),
              .o_hi(comb[i+DIST])
          );
        end
      end
    end

    // Pipeline register
    if ((LAYER_BASE + l + 1) % LAYERS_PER_REG == 0 || (REG_LAST && l == LAYERS - 1)) begin : g_reg
      always_ff @(posedge i_clk) begin
        q <= comb;
      end
    end else begin : g_wire
      assign q = comb;
    end
  end

  assign o_list = g_layer[LAYERS-1].q;

endmodule
