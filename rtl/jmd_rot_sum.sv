// Row sums, rounding and saturation of jmd_rot.
//
// The products of the ROT_CMUL multipliers run through two-operand adder
// trees, one register stage per add: one tree per row over the left half of
// the feeds and one per row over each remaining quarter. The row total is
// rounded by an increment by its bit Q_FRAC-1 in the saturation stage, and the
// result is the real-valued z with Re z_k at 2k and Im z_k at 2k+1.
module jmd_rot_sum
  import jmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic        [  ROT_CMUL-1:0] i_prod_valid,
    input logic signed [ROT_PROD_W-1:0] i_prod       [ROT_CMUL][2],
    input logic                         i_total_valid,

    output logic [NUM_LEVELS-1:0][Z_W-1:0] o_z
);

  localparam int HALF_ROWS = NT_MAX / 2;
  localparam int HALF_FEEDS = ROT_HALF_FEEDS;
  localparam int QUARTER_FEEDS = NR_MAX / 4;
  localparam int LEFT_LEVELS = $clog2(HALF_FEEDS);
  localparam int QUARTER_LEVELS = $clog2(QUARTER_FEEDS);
  localparam int PROD_W = ROT_PROD_W;
  localparam int ACC_W = PROD_W + $clog2(NR_MAX);
  localparam int HIGH_W = ACC_W - Q_FRAC;

  localparam logic signed [HIGH_W-1:0] Z_LIMIT = HIGH_W'((1 << (Z_W - 1)) - 1);

  typedef logic signed [ACC_W-1:0] acc_t;

  acc_t left_sum[HALF_ROWS][2];
  acc_t quarter_sum[NT_MAX][2];
  acc_t first_r[HALF_ROWS][2];
  acc_t row_r[NT_MAX][2];
  acc_t total[NT_MAX][2];
  logic [HIGH_W:0] total_r[NT_MAX][2];
  logic unused_total;
  logic [NT_MAX-1:0][1:0][Z_W-1:0] z_r;

  // Left-feed trees, half 0 rows entering a cycle before half 1 rows
  for (genvar level = 1; level <= LEFT_LEVELS; level++) begin : g_left
    localparam int NODES = HALF_FEEDS >> level;
    localparam int W = PROD_W + level;

    logic signed [W-1:0] in_a [HALF_ROWS][2][NODES];
    logic signed [W-1:0] in_b [HALF_ROWS][2][NODES];
    logic signed [W-1:0] sum_r[HALF_ROWS][2][NODES];

    for (genvar r = 0; r < HALF_ROWS; r++) begin : g_row
      for (genvar comp = 0; comp < 2; comp++) begin : g_comp
        for (genvar n = 0; n < NODES; n++) begin : g_node
          if (level == 1) begin : g_leaf
            assign in_a[r][comp][n] = W'(i_prod[r*HALF_FEEDS+2*n][comp]);
            assign in_b[r][comp][n] = W'(i_prod[r*HALF_FEEDS+2*n+1][comp]);
          end else begin : g_inner
            assign in_a[r][comp][n] = W'(g_left[level-1].sum_r[r][comp][2*n]);
            assign in_b[r][comp][n] = W'(g_left[level-1].sum_r[r][comp][2*n+1]);
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int r = 0; r < HALF_ROWS; r++) begin
        for (int comp = 0; comp < 2; comp++) begin
          for (int n = 0; n < NODES; n++) begin
            sum_r[r][comp][n] <= in_a[r][comp][n] + in_b[r][comp][n];
          end
        end
      end
    end
  end

  // Quarter-feed trees, the third quarter entering a cycle before the last
  // Row r of half h uses multipliers r * HALF_FEEDS + h * QUARTER_FEEDS on.
  for (genvar level = 1; level <= QUARTER_LEVELS; level++) begin : g_quarter
    localparam int NODES = QUARTER_FEEDS >> level;
    localparam int W = PROD_W + level;

    logic signed [W-1:0] in_a [NT_MAX][2][NODES];
    logic signed [W-1:0] in_b [NT_MAX][2][NODES];
    logic signed [W-1:0] sum_r[NT_MAX][2][NODES];

    for (genvar k = 0; k < NT_MAX; k++) begin : g_row
      localparam int BASE = (k % HALF_ROWS) * HALF_FEEDS + (k / HALF_ROWS) * QUARTER_FEEDS;

      for (genvar comp = 0; comp < 2; comp++) begin : g_comp
        for (genvar n = 0; n < NODES; n++) begin : g_node
          if (level == 1) begin : g_leaf
            assign in_a[k][comp][n] = W'(i_prod[BASE+2*n][comp]);
            assign in_b[k][comp][n] = W'(i_prod[BASE+2*n+1][comp]);
          end else begin : g_inner
            assign in_a[k][comp][n] = W'(g_quarter[level-1].sum_r[k][comp][2*n]);
            assign in_b[k][comp][n] = W'(g_quarter[level-1].sum_r[k][comp][2*n+1]);
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int k = 0; k < NT_MAX; k++) begin
        for (int comp = 0; comp < 2; comp++) begin
          for (int n = 0; n < NODES; n++) begin
            sum_r[k][comp][n] <= in_a[k][comp][n] + in_b[k][comp][n];
          end
        end
      end
    end
  end

  always_comb begin
    for (int comp = 0; comp < 2; comp++) begin
      for (int r = 0; r < HALF_ROWS; r++) begin
        left_sum[r][comp] = acc_t'(g_left[LEFT_LEVELS].sum_r[r][comp][0]);
      end
      for (int k = 0; k < NT_MAX; k++) begin
        quarter_sum[k][comp] = acc_t'(g_quarter[QUARTER_LEVELS].sum_r[k][comp][0]);
      end
    end
  end

  // Row totals
  // Half 0's left sums leave their tree a cycle before half 1's meet the
  // third quarter, and wait in first_r. Every register here is consumed in
  // the next cycle, so none needs an enable.
  // Only the bits from Q_FRAC-1 up are kept, the rest only carry into them.
  always_comb begin
    unused_total = 1'b0;
    for (int k = 0; k < NT_MAX; k++) begin
      for (int comp = 0; comp < 2; comp++) begin
        total[k][comp] = row_r[k][comp] + quarter_sum[k][comp];
        unused_total ^= ^total[k][comp][Q_FRAC-2:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    first_r <= left_sum;
    for (int k = 0; k < NT_MAX; k++) begin
      for (int comp = 0; comp < 2; comp++) begin
        row_r[k][comp]   <= ((k < HALF_ROWS) ? first_r[k%HALF_ROWS][comp] :
            left_sum[k%HALF_ROWS][comp]) + quarter_sum[k][comp];
        total_r[k][comp] <= total[k][comp][ACC_W-1:Q_FRAC-1];
      end
    end
  end

  // Rounding and saturation
  // z = SAT(high + round) with high the total above Q_FRAC and round its
  // bit Q_FRAC-1. The limits are checked on high, so the increment runs
  // beside the compares.
  always_ff @(posedge i_clk) begin
    if (i_total_valid) begin
      for (int k = 0; k < NT_MAX; k++) begin
        for (int comp = 0; comp < 2; comp++) begin
          logic signed [HIGH_W-1:0] high;
          logic round;
          high  = total_r[k][comp][HIGH_W:1];
          round = total_r[k][comp][0];
          if (high > Z_LIMIT || (high == Z_LIMIT && round)) begin
            z_r[k][comp] <= Z_W'(Z_LIMIT);
          end else if (high < -Z_LIMIT - 1 || (high == -Z_LIMIT - 1 && !round)) begin
            z_r[k][comp] <= Z_W'(-Z_LIMIT);
          end else begin
            z_r[k][comp] <= Z_W'(high) + Z_W'(round);
          end
        end
      end
    end
  end

  assign o_z = z_r;

  // The products of a frame leave every multiplier together, and the last of
  // them is LEFT_LEVELS cycles ahead of the saturation.
`ifndef SYNTHESIS
  a_products_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_prod_valid == '0 || i_prod_valid == '1);
  a_total_after_products :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_total_valid |-> $past(
      i_prod_valid[0], LEFT_LEVELS
  ));
`endif

endmodule
