// Rotation of a received vector by its block's Q^H.
//
// We read the two Q^H halves in the first two cycles of the frame and keep
// the ROT_CMUL complex multipliers busy for four cycles: half 0 on the left
// feeds, half 1 on the left feeds, then every row on each remaining quarter
// of the feeds. The operands are registered after the store output, and the
// row sums run through two-operand adder trees. The rounding of the row total
// is an increment by its bit Q_FRAC-1, done in the saturation stage.
module jmd_rot
  import jmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                      i_valid,
    input vec_tag_t                  i_tag,
    input logic     [SMP_WORD_W-1:0] i_data,

    output logic                 o_qh_rd,
    output logic [    CTX_W-1:0] o_qh_rd_ctx,
    output logic                 o_qh_rd_bank,
    output logic                 o_qh_rd_half,
    output logic                 o_qh_rd_last,
    input  logic [QH_HALF_W-1:0] i_qh_rd_data,

    output logic                                o_valid,
    output vec_tag_t                            o_tag,
    output logic     [ NUM_LEVELS-1:0][Z_W-1:0] o_z,
    output surv_t    [K_PER_CYCLE-1:0]          o_surv
);

  localparam int HALF_ROWS = NT_MAX / 2;
  localparam int HALF_FEEDS = NR_MAX / 2;
  localparam int QUARTER_FEEDS = NR_MAX / 4;
  localparam int LEFT_LEVELS = $clog2(HALF_FEEDS);
  localparam int QUARTER_LEVELS = $clog2(QUARTER_FEEDS);
  localparam int PROD_W = Q_W + SAMPLE_W + 1;
  localparam int ACC_W = PROD_W + $clog2(NR_MAX);
  localparam int HIGH_W = ACC_W - Q_FRAC;

  // Schedule in cycles after i_valid. Products of operand phase p (1 to 4)
  // leave the multipliers at p + 3. Half 1's left sum and the third quarter
  // meet at ROW_AT, the last quarter joins one cycle later, and the rounded
  // and saturated z follows.
  localparam int PROD_LAG = 3;
  localparam int LEFT_AT = 1 + PROD_LAG;
  localparam int QUARTER_AT = 3 + PROD_LAG;
  localparam int ROW_AT = LEFT_AT + 1 + LEFT_LEVELS;
  localparam int TOTAL_AT = ROW_AT + 1;
  localparam int LATENCY = TOTAL_AT + 2;
  localparam int TAG_STAGES = (LATENCY - 1) / FRAME;

  localparam logic signed [HIGH_W-1:0] Z_LIMIT = HIGH_W'((1 << (Z_W - 1)) - 1);

  if (ROT_CMUL != HALF_ROWS * HALF_FEEDS || NR_MAX % 8 != 0 ||
      QUARTER_AT + QUARTER_LEVELS != ROW_AT)
  begin : g_bad_build
    $error("jmd_rot expects NR_MAX 8 or 16 and ROT_CMUL = NT_MAX NR_MAX / 4");
  end

  typedef logic signed [ACC_W-1:0] acc_t;

  logic [LATENCY:1] phase_r;
  vec_tag_t [TAG_STAGES:0] tag_r;
  logic [NR_MAX-1:0][31:0] y_r;
  logic [HALF_ROWS-1:0][HALF_FEEDS-1:0][31:0] qh_left_r;
  logic [HALF_ROWS-1:0][NR_MAX-1:0][31:0] qh_rd;
  logic operand_load;
  logic mul_valid;
  logic [ROT_CMUL-1:0] mul_out_valid;
  logic unused_mul_out_valid;
  logic [ROT_CMUL-1:0][31:0] mul_q_nxt;
  logic [HALF_FEEDS-1:0][31:0] mul_y_nxt;
  logic [ROT_CMUL-1:0][31:0] mul_q_r;
  logic [HALF_FEEDS-1:0][31:0] mul_y_r;
  logic signed [PROD_W-1:0] prod[ROT_CMUL][2];
  acc_t left_sum[HALF_ROWS][2];
  acc_t quarter_sum[NT_MAX][2];
  acc_t first_r[HALF_ROWS][2];
  acc_t row_r[NT_MAX][2];
  acc_t total[NT_MAX][2];
  logic [HIGH_W:0] total_r[NT_MAX][2];
  logic unused_total;
  logic [NT_MAX-1:0][1:0][Z_W-1:0] z_r;

  // Frame phases, bit p high p cycles after i_valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= {phase_r[LATENCY-1:1], i_valid};
    end
  end

  // Q^H reads, half 0 then half 1
  assign o_qh_rd = i_valid || phase_r[1];
  assign o_qh_rd_ctx = phase_r[1] ? tag_r[0].ctx : i_tag.ctx;
  assign o_qh_rd_bank = phase_r[1] ? tag_r[0].bank : i_tag.bank;
  assign o_qh_rd_half = phase_r[1];
  assign o_qh_rd_last = phase_r[1] && tag_r[0].blk_last;

  assign qh_rd = i_qh_rd_data;

  // Vector and tag capture
  // Half 0's upper feeds are kept for cycles 3 and 4. Half 1 is taken
  // straight from the store, whose read data holds until the next read.
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      tag_r[0] <= i_tag;
      y_r      <= i_data;
    end
    if (phase_r[1]) begin
      for (int r = 0; r < HALF_ROWS; r++) begin
        qh_left_r[r] <= qh_rd[r][NR_MAX-1:HALF_FEEDS];
      end
    end
    for (int s = 1; s <= TAG_STAGES; s++) begin
      if (phase_r[FRAME*s]) begin
        tag_r[s] <= tag_r[s-1];
      end
    end
  end

  // Multiplier operands
  // Multiplier r * HALF_FEEDS + f works on row r of a half. Its sample
  // depends on f only, so one sample register serves every row.
  always_comb begin
    for (int f = 0; f < HALF_FEEDS; f++) begin
      if (phase_r[1] || phase_r[2]) begin
        mul_y_nxt[f] = y_r[f];
      end else if (phase_r[3]) begin
        mul_y_nxt[f] = y_r[HALF_FEEDS+f%QUARTER_FEEDS];
      end else begin
        mul_y_nxt[f] = y_r[3*QUARTER_FEEDS+f%QUARTER_FEEDS];
      end
      for (int r = 0; r < HALF_ROWS; r++) begin
        if (phase_r[1] || phase_r[2]) begin
          mul_q_nxt[r*HALF_FEEDS+f] = qh_rd[r][f];
        end else if (f < QUARTER_FEEDS) begin
          mul_q_nxt[r*HALF_FEEDS+f] = phase_r[3] ? qh_left_r[r][f] : qh_left_r[r][QUARTER_FEEDS+f];
        end else begin
          mul_q_nxt[r*HALF_FEEDS+f] = phase_r[3] ? qh_rd[r][QUARTER_FEEDS+f] : qh_rd[r][HALF_FEEDS+f];
        end
      end
    end
  end

  assign operand_load = |phase_r[4:1];

  always_ff @(posedge i_clk) begin
    if (operand_load) begin
      mul_q_r <= mul_q_nxt;
      mul_y_r <= mul_y_nxt;
    end
  end

  assign mul_valid = |phase_r[5:2];
  assign unused_mul_out_valid = ^mul_out_valid;

  for (genvar m = 0; m < ROT_CMUL; m++) begin : g_mul
    jmd_cmul #(
        .A_W   (Q_W),
        .B_W   (SAMPLE_W),
        .CONJ_A(1'b0),
        .PIPE  (2)
    ) u_cmul (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(mul_valid),
        .i_a_re (mul_q_r[m][15:0]),
        .i_a_im (mul_q_r[m][31:16]),
        .i_b_re (mul_y_r[m%HALF_FEEDS][15:0]),
        .i_b_im (mul_y_r[m%HALF_FEEDS][31:16]),
        .o_valid(mul_out_valid[m]),
        .o_p_re (prod[m][0]),
        .o_p_im (prod[m][1])
    );
  end

  // Left-feed trees, half 0 rows entering at LEFT_AT and half 1 rows a cycle later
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
            assign in_a[r][comp][n] = W'(prod[r*HALF_FEEDS+2*n][comp]);
            assign in_b[r][comp][n] = W'(prod[r*HALF_FEEDS+2*n+1][comp]);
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

  // Quarter-feed trees, the third quarter entering at QUARTER_AT and the last a cycle later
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
            assign in_a[k][comp][n] = W'(prod[BASE+2*n][comp]);
            assign in_b[k][comp][n] = W'(prod[BASE+2*n+1][comp]);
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
  // Half 0's left sums leave their tree a cycle before ROW_AT and wait in
  // first_r. Every register here is consumed in the next cycle, so none
  // needs an enable.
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
    if (phase_r[LATENCY-1]) begin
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

  // Root frame
  assign o_valid = phase_r[LATENCY];
  assign o_tag = tag_r[TAG_STAGES];
  assign o_z = z_r;

  always_comb begin
    o_surv = '0;
    o_surv[0].valid = phase_r[LATENCY];
  end

`ifndef SYNTHESIS
  a_frame_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> phase_r[3:1] == '0);
`endif

endmodule
