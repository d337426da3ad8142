// Nearest point and Schnorr-Euchner order of the level stage. We compare each
// residual b with the thresholds k rd, formed once per frame, to find the
// nearest constellation point and the side b lies on, and list every parent's
// children outward from that point, so each list comes out in metric order.
// The products b^2 and b rd for the child metrics are formed here, in the
// same register stage.
module jmd_lvl_enumerate
  import jmd_pkg::*;
#(
    localparam int CHILDREN  = LVL_CHILDREN,
    localparam int MAG_W     = LVL_MAG_W,
    localparam int SQUARE_W  = LVL_SQUARE_W,
    localparam int PRODUCT_W = LVL_PRODUCT_W
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    // the frame's row, held for the frame
    input  logic                                               i_row_valid,
    input  logic   [        R_W-1:0]                           i_rd,
    input  logic                                               i_pass,
    input  mod_e                                               i_mod,
    input  kmode_e                                             i_k,
    // residuals, one cycle after the row
    input  logic   [K_PER_CYCLE-1:0]                           i_parent_valid,
    input  logic   [K_PER_CYCLE-1:0][ METRIC_W-1:0]            i_parent_metric,
    input  logic   [K_PER_CYCLE-1:0][      B_W-1:0]            i_residual,
    // row strobe, one cycle after the input row
    output logic                                               o_row_valid,
    // children in Schnorr-Euchner order, two cycles after the input row
    output logic   [K_PER_CYCLE-1:0][ METRIC_W-1:0]            o_parent_metric,
    output logic   [K_PER_CYCLE-1:0][ SQUARE_W-1:0]            o_square,
    output logic   [K_PER_CYCLE-1:0][PRODUCT_W-1:0]            o_product,
    output logic   [K_PER_CYCLE-1:0][ CHILDREN-1:0]            o_child_valid,
    output logic   [K_PER_CYCLE-1:0][ CHILDREN-1:0][SYM_W-1:0] o_child_sym,
    output logic   [K_PER_CYCLE-1:0][ CHILDREN-1:0][MAG_W-1:0] o_child_mag,
    output logic   [K_PER_CYCLE-1:0][ CHILDREN-1:0]            o_child_zero,
    output logic   [K_PER_CYCLE-1:0][ CHILDREN-1:0][      1:0] o_child_sub
);

  localparam int PAM_MAX = LVL_PAM_MAX;
  localparam int MAGS = LVL_MAGS;
  localparam int THRESHOLD_W = R_W + 4;
  localparam int THRESHOLDS = 2 * PAM_MAX - 1;

  function automatic int unsigned pam_of(input mod_e mod);
    pam_of = 2 << (bits_per_dim(mod) - 1);
  endfunction

  // Schnorr-Euchner child of a given rank around the nearest point index
  function automatic logic [SYM_W-1:0] child_sym(input int rank, input int nearest, input logic up,
                                                 input int pam);
    int above;
    int below;
    int both;
    int step;
    int offset;
    above = pam - 1 - nearest;
    below = nearest;
    both  = (above < below) ? above : below;
    step  = (rank + 1) >> 1;
    if (rank == 0) begin
      offset = 0;
    end else if (rank <= 2 * both) begin
      offset = ((rank & 1) == 1) == up ? step : -step;
    end else begin
      offset = (above > below) ? rank - both : both - rank;
    end
    child_sym = SYM_W'(2 * (nearest + offset) - (pam - 1));
  endfunction

  logic                                                 frame3_r;
  logic   [ THRESHOLDS-1:0][THRESHOLD_W-1:0]            threshold_b_r;
  logic   [        R_W-1:0]                             rd_b_r;
  logic                                                 pass_b_r;
  mod_e                                                 mod_b_r;
  kmode_e                                               k_b_r;

  logic   [K_PER_CYCLE-1:0][   METRIC_W-1:0]            par4_metric_r;
  logic   [K_PER_CYCLE-1:0][   SQUARE_W-1:0]            square_r;
  logic   [K_PER_CYCLE-1:0][  PRODUCT_W-1:0]            product_r;
  logic   [K_PER_CYCLE-1:0][   CHILDREN-1:0]            child_valid_r;
  logic   [K_PER_CYCLE-1:0][   CHILDREN-1:0][SYM_W-1:0] child_sym_r;
  logic   [K_PER_CYCLE-1:0][   CHILDREN-1:0][MAG_W-1:0] child_mag_r;
  logic   [K_PER_CYCLE-1:0][   CHILDREN-1:0]            child_zero_r;
  logic   [K_PER_CYCLE-1:0][   CHILDREN-1:0][      1:0] child_sub_r;

  logic   [ THRESHOLDS-1:0][THRESHOLD_W-1:0]            threshold_nxt;
  logic   [K_PER_CYCLE-1:0][   SQUARE_W-1:0]            square_nxt;
  logic   [K_PER_CYCLE-1:0][  PRODUCT_W-1:0]            product_nxt;
  logic   [K_PER_CYCLE-1:0][   CHILDREN-1:0]            child_valid_nxt;
  logic   [K_PER_CYCLE-1:0][   CHILDREN-1:0][SYM_W-1:0] child_sym_nxt;
  logic   [K_PER_CYCLE-1:0][   CHILDREN-1:0][MAG_W-1:0] child_mag_nxt;
  logic   [K_PER_CYCLE-1:0][   CHILDREN-1:0]            child_zero_nxt;
  logic   [K_PER_CYCLE-1:0][   CHILDREN-1:0][      1:0] child_sub_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame3_r <= 1'b0;
    end else begin
      frame3_r <= i_row_valid;
    end
  end

  // Thresholds k r_d for k = -7 .. 7
  always_comb begin
    logic signed [THRESHOLD_W-1:0] rd;
    logic signed [THRESHOLD_W-1:0] rd3;
    logic signed [THRESHOLD_W-1:0] pos [PAM_MAX];
    rd = THRESHOLD_W'(i_rd);
    rd3 = (rd <<< 1) + rd;
    pos[0] = '0;
    pos[1] = rd;
    pos[2] = rd <<< 1;
    pos[3] = rd3;
    pos[4] = rd <<< 2;
    pos[5] = (rd <<< 2) + rd;
    pos[6] = rd3 <<< 1;
    pos[7] = (rd <<< 3) - rd;
    for (int k = 0; k < PAM_MAX; k++) begin
      threshold_nxt[PAM_MAX-1+k] = pos[k];
      threshold_nxt[PAM_MAX-1-k] = -pos[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_row_valid) begin
      threshold_b_r <= threshold_nxt;
      rd_b_r        <= i_rd;
      pass_b_r      <= i_pass;
      mod_b_r       <= i_mod;
      k_b_r         <= i_k;
    end
  end

  assign o_row_valid = frame3_r;

  // Products and Schnorr-Euchner order
  always_comb begin
    int unsigned pam;
    int unsigned count;
    pam   = pam_of(mod_b_r);
    count = (k_value(k_b_r) < pam) ? k_value(k_b_r) : pam;
    for (int lane = 0; lane < K_PER_CYCLE; lane++) begin
      logic signed [B_W-1:0] b;
      logic [THRESHOLDS-1:0] ge;
      int nearest;
      int first;
      logic up;
      logic signed [SQUARE_W-1:0] square;
      logic signed [PRODUCT_W-1:0] product;
      b = signed'(i_residual[lane]);

      // Both products fit their widths, so they are formed modulo 2^width
      square = b * b;
      product = b * signed'({1'b0, rd_b_r});
      square_nxt[lane] = square;
      product_nxt[lane] = product;

      for (int k = 0; k < THRESHOLDS; k++) begin
        ge[k] = THRESHOLD_W'(b) >= signed'(threshold_b_r[k]);
      end
      nearest = 0;
      for (int m = 1 - PAM_MAX / 2; m < PAM_MAX / 2; m++) begin
        if (m > -int'(pam >> 1) && m < int'(pam >> 1) && ge[PAM_MAX-1+2*m]) begin
          nearest++;
        end
      end
      first = 2 * nearest - (int'(pam) - 1);
      up = ge[PAM_MAX-1+first];

      for (int c = 0; c < CHILDREN; c++) begin
        if (pass_b_r) begin
          child_sym_nxt[lane][c]   = '0;
          child_valid_nxt[lane][c] = i_parent_valid[lane] && c == 0;
        end else begin
          child_sym_nxt[lane][c]   = child_sym(c, nearest, up, pam);
          child_valid_nxt[lane][c] = i_parent_valid[lane] && c < int'(count);
        end
      end

      // 2|s| (b r_d) is (b r_d) << (mag + 1), plus or minus (b r_d) << 1 from 3 up
      for (int c = 0; c < CHILDREN; c++) begin
        logic [SYM_W-1:0] sym;
        logic [MAG_W-1:0] mag;
        logic sub;
        sym = child_sym_nxt[lane][c];
        mag = sym_mag(sym);
        sub = sym != '0 && !sym[SYM_W-1];
        child_mag_nxt[lane][c] = mag;
        child_zero_nxt[lane][c] = sym == '0;
        child_sub_nxt[lane][c] = {sym != '0 && mag != '0 && (sub ^ (mag == MAG_W'(MAGS - 1))), sub};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    par4_metric_r <= i_parent_metric;
    square_r      <= square_nxt;
    product_r     <= product_nxt;
    child_valid_r <= child_valid_nxt;
    child_sym_r   <= child_sym_nxt;
    child_mag_r   <= child_mag_nxt;
    child_zero_r  <= child_zero_nxt;
    child_sub_r   <= child_sub_nxt;
  end

  assign o_parent_metric = par4_metric_r;
  assign o_square = square_r;
  assign o_product = product_r;
  assign o_child_valid = child_valid_r;
  assign o_child_sym = child_sym_r;
  assign o_child_mag = child_mag_r;
  assign o_child_zero = child_zero_r;
  assign o_child_sub = child_sub_r;

`ifndef SYNTHESIS
  logic [4:0] row_beats_r;
  logic       child_beat;
  logic       children_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_beats_r <= '0;
    end else begin
      row_beats_r <= {row_beats_r[3:0], i_row_valid};
    end
  end

  assign child_beat = row_beats_r[4:1] != '0;

  // Valid children form a prefix and carry odd symbols, or the single zero
  // child of a pass-through stage
  always_comb begin
    children_ok = 1'b1;
    for (int lane = 0; lane < K_PER_CYCLE; lane++) begin
      for (int c = 0; c < CHILDREN; c++) begin
        if (child_valid_r[lane][c]) begin
          if (c > 0 && !child_valid_r[lane][c-1]) begin
            children_ok = 1'b0;
          end
          if (!child_sym_r[lane][c][0] && (child_sym_r[lane][c] != '0 || c > 0)) begin
            children_ok = 1'b0;
          end
        end
      end
    end
  end

  a_row_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_valid |-> row_beats_r[2:0] == '0);
  a_children :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) child_beat |-> children_ok);
`endif

endmodule
