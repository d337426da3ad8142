// Rotation of a received vector by its block's Q^H.
//
// We read the two Q^H halves in the first two cycles of the frame and keep
// the ROT_CMUL complex multipliers busy for four cycles: half 0 on the left
// feeds, half 1 on the left feeds, then every row on each remaining quarter
// of the feeds. Row sums use three-operand adders with the rounding constant
// folded into the first one, so the last quarter needs only two adder stages
// and the root frame leaves eight cycles after the vector arrives.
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

  localparam int LATENCY = 8;
  localparam int HALF_ROWS = NT_MAX / 2;
  localparam int HALF_FEEDS = NR_MAX / 2;
  localparam int QUARTER_FEEDS = NR_MAX / 4;
  localparam int PAIRS = QUARTER_FEEDS / 2;
  localparam int PROD_W = Q_W + SAMPLE_W + 1;
  localparam int ACC_W = PROD_W + $clog2(NR_MAX) + 1;
  localparam int TERMS = 9;
  localparam logic [ACC_W-1:0] ROUND_HALF = ACC_W'(1) << (Q_FRAC - 1);
  localparam logic signed [ACC_W-Q_FRAC-1:0] Z_LIMIT = (ACC_W - Q_FRAC)'((1 << (Z_W - 1)) - 1);

  if (ROT_CMUL != HALF_ROWS * HALF_FEEDS || NR_MAX % 8 != 0 || HALF_FEEDS + 1 > TERMS ||
      PAIRS > 2)
  begin : g_bad_build
    $error("jmd_rot expects NR_MAX 8 or 16 and ROT_CMUL = NT_MAX NR_MAX / 4");
  end

  typedef logic signed [ACC_W-1:0] acc_t;

  // Three operands through one carry-save layer and a single carry-propagate
  // adder. The extra full-adder delay is the only logic in front of the add.
  function automatic acc_t add3(acc_t a, acc_t b, acc_t c);
    logic [ACC_W-1:0] sum_bits;
    logic [ACC_W-1:0] carry_bits;
    sum_bits   = a ^ b ^ c;
    carry_bits = ((a & b) | (a & c) | (b & c)) << 1;
    return acc_t'(sum_bits + carry_bits);
  endfunction

  logic [LATENCY:1] phase_r;
  vec_tag_t tag_r;
  vec_tag_t out_tag_r;
  logic [NR_MAX-1:0][31:0] y_r;
  logic [HALF_ROWS-1:0][HALF_FEEDS-1:0][31:0] qh_left_r;
  logic [HALF_ROWS-1:0][NR_MAX-1:0][31:0] qh_rd;
  logic mul_valid;
  logic [ROT_CMUL-1:0] mul_out_valid;
  logic unused_mul_out_valid;
  logic [ROT_CMUL-1:0][31:0] mul_q;
  logic [ROT_CMUL-1:0][31:0] mul_y;
  logic signed [PROD_W-1:0] prod_re[ROT_CMUL];
  logic signed [PROD_W-1:0] prod_im[ROT_CMUL];
  acc_t left_terms[HALF_ROWS][2][TERMS];
  acc_t group_r[HALF_ROWS][2][3];
  acc_t left_sum[HALF_ROWS][2];
  acc_t first_r[NT_MAX][2];
  acc_t pair_r[NT_MAX][2][2];
  acc_t acc_r[NT_MAX][2];
  acc_t row_sum[NT_MAX][2];
  logic signed [ACC_W-Q_FRAC-1:0] row_scaled[NT_MAX][2];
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
  assign o_qh_rd_ctx = phase_r[1] ? tag_r.ctx : i_tag.ctx;
  assign o_qh_rd_bank = phase_r[1] ? tag_r.bank : i_tag.bank;
  assign o_qh_rd_half = phase_r[1];
  assign o_qh_rd_last = phase_r[1] && tag_r.blk_last;

  assign qh_rd = i_qh_rd_data;

  // Vector and tag capture
  // The left feeds of half 0 are kept for cycles 3 and 4. Half 1 is taken
  // straight from the store, whose read data holds until the next read.
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      tag_r <= i_tag;
      y_r   <= i_data;
    end
    if (phase_r[1]) begin
      for (int r = 0; r < HALF_ROWS; r++) begin
        qh_left_r[r] <= qh_rd[r][NR_MAX-1:HALF_FEEDS];
      end
    end
    if (phase_r[4]) begin
      out_tag_r <= tag_r;
    end
  end

  // Multiplier operands
  // Multiplier r * HALF_FEEDS + f works on row r of a half. The first two
  // chunks multiply the store output without an input register, which costs
  // the macro's 0.22 ns clock-to-output in front of the multiplier and keeps
  // the rotation within eight cycles.
  always_comb begin
    for (int r = 0; r < HALF_ROWS; r++) begin
      for (int f = 0; f < HALF_FEEDS; f++) begin
        if (phase_r[1] || phase_r[2]) begin
          mul_q[r*HALF_FEEDS+f] = qh_rd[r][f];
          mul_y[r*HALF_FEEDS+f] = y_r[f];
        end else if (f < QUARTER_FEEDS) begin
          mul_q[r*HALF_FEEDS+f] = phase_r[3] ? qh_left_r[r][f] : qh_left_r[r][QUARTER_FEEDS+f];
          mul_y[r*HALF_FEEDS+f] = phase_r[3] ? y_r[HALF_FEEDS+f] : y_r[3*QUARTER_FEEDS+f];
        end else begin
          mul_q[r*HALF_FEEDS+f] = phase_r[3] ? qh_rd[r][QUARTER_FEEDS+f] : qh_rd[r][HALF_FEEDS+f];
          mul_y[r*HALF_FEEDS+f] = phase_r[3] ? y_r[QUARTER_FEEDS+f] : y_r[HALF_FEEDS+f];
        end
      end
    end
  end

  assign mul_valid = |phase_r[4:1];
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
        .i_a_re (mul_q[m][15:0]),
        .i_a_im (mul_q[m][31:16]),
        .i_b_re (mul_y[m][15:0]),
        .i_b_im (mul_y[m][31:16]),
        .o_valid(mul_out_valid[m]),
        .o_p_re (prod_re[m]),
        .o_p_im (prod_im[m])
    );
  end

  // Left-feed sums, half 0 rows in cycle 3 and half 1 rows in cycle 4
  always_comb begin
    for (int r = 0; r < HALF_ROWS; r++) begin
      for (int t = 0; t < TERMS; t++) begin
        if (t < HALF_FEEDS) begin
          left_terms[r][0][t] = acc_t'(prod_re[r*HALF_FEEDS+t]);
          left_terms[r][1][t] = acc_t'(prod_im[r*HALF_FEEDS+t]);
        end else if (t == HALF_FEEDS) begin
          left_terms[r][0][t] = ROUND_HALF;
          left_terms[r][1][t] = ROUND_HALF;
        end else begin
          left_terms[r][0][t] = '0;
          left_terms[r][1][t] = '0;
        end
      end
      for (int comp = 0; comp < 2; comp++) begin
        left_sum[r][comp] = add3(group_r[r][comp][0], group_r[r][comp][1], group_r[r][comp][2]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < HALF_ROWS; r++) begin
      for (int comp = 0; comp < 2; comp++) begin
        if (phase_r[3] || phase_r[4]) begin
          for (int g = 0; g < 3; g++) begin
            group_r[r][comp][g] <= add3(left_terms[r][comp][3*g], left_terms[r][comp][3*g+1],
                                        left_terms[r][comp][3*g+2]);
          end
        end
        if (phase_r[4]) begin
          first_r[r][comp] <= left_sum[r][comp];
        end
        if (phase_r[5]) begin
          first_r[HALF_ROWS+r][comp] <= left_sum[r][comp];
        end
      end
    end
  end

  // Quarter-feed pairs, the third quarter in cycle 5 and the last in cycle 6
  // Row r of half h uses multipliers r * HALF_FEEDS + h * QUARTER_FEEDS on.
  always_ff @(posedge i_clk) begin
    if (phase_r[5] || phase_r[6]) begin
      for (int h = 0; h < 2; h++) begin
        for (int r = 0; r < HALF_ROWS; r++) begin
          for (int p = 0; p < 2; p++) begin
            if (p < PAIRS) begin
              pair_r[h*HALF_ROWS+r][0][p] <=
                  acc_t'(prod_re[r*HALF_FEEDS+h*QUARTER_FEEDS+2*p]) +
                  acc_t'(prod_re[r*HALF_FEEDS+h*QUARTER_FEEDS+2*p+1]);
              pair_r[h*HALF_ROWS+r][1][p] <=
                  acc_t'(prod_im[r*HALF_FEEDS+h*QUARTER_FEEDS+2*p]) +
                  acc_t'(prod_im[r*HALF_FEEDS+h*QUARTER_FEEDS+2*p+1]);
            end else begin
              pair_r[h*HALF_ROWS+r][0][p] <= '0;
              pair_r[h*HALF_ROWS+r][1][p] <= '0;
            end
          end
        end
      end
    end
  end

  // Row totals, running sum in cycle 6 and final in cycle 7
  always_comb begin
    for (int k = 0; k < NT_MAX; k++) begin
      for (int comp = 0; comp < 2; comp++) begin
        row_sum[k][comp] = add3(phase_r[6] ? first_r[k][comp] : acc_r[k][comp], pair_r[k][comp][0],
                                pair_r[k][comp][1]);
        row_scaled[k][comp] = row_sum[k][comp][ACC_W-1:Q_FRAC];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NT_MAX; k++) begin
      for (int comp = 0; comp < 2; comp++) begin
        if (phase_r[6]) begin
          acc_r[k][comp] <= row_sum[k][comp];
        end
        if (phase_r[7]) begin
          if (row_scaled[k][comp] > Z_LIMIT) begin
            z_r[k][comp] <= Z_W'(Z_LIMIT);
          end else if (row_scaled[k][comp] < -Z_LIMIT) begin
            z_r[k][comp] <= Z_W'(-Z_LIMIT);
          end else begin
            z_r[k][comp] <= Z_W'(row_scaled[k][comp]);
          end
        end
      end
    end
  end

  // Root frame
  assign o_valid = phase_r[LATENCY];
  assign o_tag = out_tag_r;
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
