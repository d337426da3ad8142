// Frame timing, Q^H reads and multiplier operands of jmd_rot.
//
// We read the two Q^H halves in the first two cycles of the frame and steer
// four cycles of operands into registers in front of the ROT_CMUL complex
// multipliers: half 0 on the left feeds, half 1 on the left feeds, then every
// row on each remaining quarter of the feeds. The frame's phase register also
// times the saturation in jmd_rot_sum and the root frame out.
module jmd_rot_operand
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

    output logic                                o_mul_valid,
    output logic     [      ROT_CMUL-1:0][31:0] o_mul_q,
    output logic     [ROT_HALF_FEEDS-1:0][31:0] o_mul_y,
    output logic                                o_total_valid,
    output logic                                o_valid,
    output vec_tag_t                            o_tag,
    output surv_t    [   K_PER_CYCLE-1:0]       o_surv
);

  localparam int HALF_ROWS = NT_MAX / 2;
  localparam int HALF_FEEDS = ROT_HALF_FEEDS;
  localparam int QUARTER_FEEDS = NR_MAX / 4;
  localparam int LEFT_LEVELS = $clog2(HALF_FEEDS);
  localparam int QUARTER_LEVELS = $clog2(QUARTER_FEEDS);

  // Schedule in cycles after i_valid. Products of operand phase p (1 to 4)
  // leave the multipliers at p + 3. In jmd_rot_sum, half 1's left sum and the
  // third quarter meet at ROW_AT, the last quarter joins one cycle later, and
  // the rounded and saturated z follows.
  localparam int PROD_LAG = 3;
  localparam int LEFT_AT = 1 + PROD_LAG;
  localparam int QUARTER_AT = 3 + PROD_LAG;
  localparam int ROW_AT = LEFT_AT + 1 + LEFT_LEVELS;
  localparam int TOTAL_AT = ROW_AT + 1;
  localparam int LATENCY = TOTAL_AT + 2;
  localparam int TAG_STAGES = (LATENCY - 1) / FRAME;

  if (ROT_CMUL != HALF_ROWS * HALF_FEEDS || NR_MAX % 8 != 0 ||
      QUARTER_AT + QUARTER_LEVELS != ROW_AT)
  begin : g_bad_build
    $error("jmd_rot expects NR_MAX 8 or 16 and ROT_CMUL = NT_MAX NR_MAX / 4");
  end

  logic     [     LATENCY:1]                       phase_r;
  vec_tag_t [  TAG_STAGES:0]                       tag_r;
  logic     [    NR_MAX-1:0][          31:0]       y_r;
  logic     [ HALF_ROWS-1:0][HALF_FEEDS-1:0][31:0] qh_left_r;
  logic     [ HALF_ROWS-1:0][    NR_MAX-1:0][31:0] qh_rd;
  logic                                            operand_load;
  logic     [  ROT_CMUL-1:0][          31:0]       mul_q_nxt;
  logic     [HALF_FEEDS-1:0][          31:0]       mul_y_nxt;
  logic     [  ROT_CMUL-1:0][          31:0]       mul_q_r;
  logic     [HALF_FEEDS-1:0][          31:0]       mul_y_r;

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

  assign o_mul_q = mul_q_r;
  assign o_mul_y = mul_y_r;

  assign o_mul_valid = |phase_r[5:2];
  assign o_total_valid = phase_r[LATENCY-1];

  // Root frame
  assign o_valid = phase_r[LATENCY];
  assign o_tag = tag_r[TAG_STAGES];

  always_comb begin
    o_surv = '0;
    o_surv[0].valid = phase_r[LATENCY];
  end

`ifndef SYNTHESIS
  a_frame_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> phase_r[3:1] == '0);
`endif

endmodule
