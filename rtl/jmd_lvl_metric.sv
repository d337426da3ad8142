// Child metrics of the level stage. Each child's metric is
// SATU((64 m_p + 32 + b^2 - 2s (b rd) + s^2 rd2) >> 6, 22), one sum per child
// from the parent's two products. The multiples of rd2 for |s| = 1, 3, 5 and 7
// are formed once per frame and shared by the lanes, and 2|s| (b rd) comes from
// shifts of b rd.
module jmd_lvl_metric
  import jmd_pkg::*;
#(
    localparam int CHILDREN  = LVL_CHILDREN,
    localparam int MAG_W     = LVL_MAG_W,
    localparam int SQUARE_W  = LVL_SQUARE_W,
    localparam int PRODUCT_W = LVL_PRODUCT_W
) (
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    // the frame's rd2, one cycle ahead of the row
    input  logic                                                i_rd2_valid,
    input  logic [       R2_W-1:0]                              i_rd2,
    // row strobe
    input  logic                                                i_row_valid,
    // children, one cycle after the row
    input  logic [K_PER_CYCLE-1:0][ METRIC_W-1:0]               i_parent_metric,
    input  logic [K_PER_CYCLE-1:0][ SQUARE_W-1:0]               i_square,
    input  logic [K_PER_CYCLE-1:0][PRODUCT_W-1:0]               i_product,
    input  logic [K_PER_CYCLE-1:0][ CHILDREN-1:0]               i_child_valid,
    input  logic [K_PER_CYCLE-1:0][ CHILDREN-1:0][   SYM_W-1:0] i_child_sym,
    input  logic [K_PER_CYCLE-1:0][ CHILDREN-1:0][   MAG_W-1:0] i_child_mag,
    input  logic [K_PER_CYCLE-1:0][ CHILDREN-1:0]               i_child_zero,
    input  logic [K_PER_CYCLE-1:0][ CHILDREN-1:0][         1:0] i_child_sub,
    // children with their metrics, two cycles after the row
    output logic                                                o_valid,
    output logic [K_PER_CYCLE-1:0][ CHILDREN-1:0]               o_child_valid,
    output logic [K_PER_CYCLE-1:0][ CHILDREN-1:0][METRIC_W-1:0] o_child_metric,
    output logic [K_PER_CYCLE-1:0][ CHILDREN-1:0][   SYM_W-1:0] o_child_sym
);

  localparam int MAGS = LVL_MAGS;
  localparam int NARROW_W = METRIC_W + METRIC_SHIFT;
  localparam int ROUND_BIAS = 1 << (METRIC_SHIFT - 1);
  // |b - s r_d| < 2^(B_W+2), so its square plus the scaled parent metric fits
  localparam int SUM_W = 2 * (B_W + 2) + 1;

  logic                                               frame4_r;
  logic                                               valid_r;
  logic [       R2_W-1:0]                             rd2_r;
  logic [       MAGS-1:0][   SUM_W-1:0]               rd2_mult_c_r;

  logic [       MAGS-1:0][   SUM_W-1:0]               rd2_mult_nxt;
  logic [K_PER_CYCLE-1:0][CHILDREN-1:0][METRIC_W-1:0] metric_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame4_r <= 1'b0;
      valid_r  <= 1'b0;
    end else begin
      frame4_r <= i_row_valid;
      valid_r  <= frame4_r;
    end
  end

  // rd2 is taken a cycle early and registered at the port, so the path from
  // the previous part carries no logic and the multiples are formed here.
  always_ff @(posedge i_clk) begin
    if (i_rd2_valid) begin
      rd2_r <= i_rd2;
    end
  end

  // rd2 multiples for |s| = 1, 3, 5, 7
  always_comb begin
    logic [SUM_W-1:0] rd2;
    rd2 = SUM_W'(rd2_r);
    rd2_mult_nxt[0] = rd2;
    rd2_mult_nxt[1] = (rd2 << 3) + rd2;
    rd2_mult_nxt[2] = (rd2 << 4) + (rd2 << 3) + rd2;
    rd2_mult_nxt[3] = (rd2 << 5) + (rd2 << 4) + rd2;
  end

  always_ff @(posedge i_clk) begin
    if (i_row_valid) begin
      rd2_mult_c_r <= rd2_mult_nxt;
    end
  end

  // Adding the parent metric before the shift gives the same result as
  // saturating the increment first, because an increment that saturates also
  // saturates the sum.
  always_comb begin
    for (int lane = 0; lane < K_PER_CYCLE; lane++) begin
      logic signed [SUM_W-1:0] br;
      br = SUM_W'(signed'(i_product[lane]));
      for (int c = 0; c < CHILDREN; c++) begin
        logic [MAG_W-1:0] mag;
        logic [SUM_W-1:0] square_term;
        logic [SUM_W-1:0] t1;
        logic [SUM_W-1:0] t2;
        logic sub1;
        logic sub2;
        // The rounding bits below the metric LSB are dropped
        /* verilator lint_off UNUSEDSIGNAL */
        logic [SUM_W-1:0] sum;
        /* verilator lint_on UNUSEDSIGNAL */
        mag  = i_child_mag[lane][c];
        sub1 = i_child_sub[lane][c][0];
        sub2 = i_child_sub[lane][c][1];
        if (i_child_zero[lane][c]) begin
          square_term = '0;
          t1 = '0;
          t2 = '0;
        end else begin
          square_term = rd2_mult_c_r[mag];
          t1 = br <<< (mag + 1);
          t2 = (mag == 0) ? '0 : br <<< 1;
        end

        sum = SUM_W'({i_parent_metric[lane], METRIC_SHIFT'(ROUND_BIAS + int'(sub1) + int'(sub2))}) +
            SUM_W'(i_square[lane]) + square_term + (sub1 ? ~t1 : t1) + (sub2 ? ~t2 : t2);
        metric_nxt[lane][c] = (sum[SUM_W-1:NARROW_W] != '0) ? METRIC_SAT :
            sum[NARROW_W-1:METRIC_SHIFT];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_child_valid  <= i_child_valid;
    o_child_sym    <= i_child_sym;
    o_child_metric <= metric_nxt;
  end

  assign o_valid = valid_r;

`ifndef SYNTHESIS
  logic       out_beat;
  logic [2:0] out_beats_r;
  logic       lists_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_beats_r <= '0;
    end else begin
      out_beats_r <= {out_beats_r[1:0], valid_r};
    end
  end

  assign out_beat = valid_r || out_beats_r != '0;

  // Each parent's valid children form a prefix with non-decreasing metrics
  always_comb begin
    lists_ok = 1'b1;
    for (int lane = 0; lane < K_PER_CYCLE; lane++) begin
      for (int c = 1; c < CHILDREN; c++) begin
        if (o_child_valid[lane][c] && (!o_child_valid[lane][c-1] ||
            o_child_metric[lane][c] < o_child_metric[lane][c-1])) begin
          lists_ok = 1'b0;
        end
      end
    end
  end

  a_lists_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_beat |-> lists_ok);
  a_out_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> out_beats_r == '0);
  a_rd2_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_valid |-> $past(i_rd2_valid));
`endif

endmodule
