// Level stage front end for real row NUM_LEVELS-1-STAGE. Each cycle of the
// frame brings K_PER_CYCLE parents. We cancel the interference of the levels
// above with shift-and-add multiples of the row, find the nearest point by
// threshold compares and expand every parent into its children in
// Schnorr-Euchner order, so each parent's list leaves sorted. A child's metric
// is b^2 - 2s(b r) + s^2 r^2 from two multiplies per parent, and the row
// multiples are formed once per frame and shared by the lanes.
module jmd_lvl
  import jmd_pkg::*;
#(
    parameter  int STAGE       = 0,
    localparam int PATH_LEVELS = (STAGE > 0) ? STAGE : 1,
    localparam int Z_ROWS      = (STAGE < NUM_LEVELS - 1) ? NUM_LEVELS - 1 - STAGE : 1,
    localparam int CHILDREN    = (K_MAX < 1 << (BITS_MAX / 2)) ? K_MAX : 1 << (BITS_MAX / 2)
) (
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    input  logic                                                      i_valid,
    input  vec_tag_t                                                  i_tag,
    input  logic     [ NUM_LEVELS-1:0][        Z_W-1:0]               i_z,
    input  surv_t    [K_PER_CYCLE-1:0]                                i_surv,
    output logic                                                      o_row_rd,
    output logic     [      CTX_W-1:0]                                o_row_rd_ctx,
    output logic                                                      o_row_rd_bank,
    output logic                                                      o_row_rd_last,
    input  r_row_t                                                    i_row_rd_data,
    // frame head and parent paths, one cycle after the input
    output logic                                                      o_head_valid,
    output vec_tag_t                                                  o_head_tag,
    output logic     [     Z_ROWS-1:0][        Z_W-1:0]               o_head_z,
    output logic     [K_PER_CYCLE-1:0][PATH_LEVELS-1:0][   SYM_W-1:0] o_path,
    // children, five cycles after the input
    output logic                                                      o_valid,
    output logic     [K_PER_CYCLE-1:0][   CHILDREN-1:0]               o_child_valid,
    output logic     [K_PER_CYCLE-1:0][   CHILDREN-1:0][METRIC_W-1:0] o_child_metric,
    output logic     [K_PER_CYCLE-1:0][   CHILDREN-1:0][   SYM_W-1:0] o_child_sym
);

  localparam int ROW = NUM_LEVELS - 1 - STAGE;
  localparam int PAM_MAX = 1 << (BITS_MAX / 2);
  localparam int MAGS = PAM_MAX / 2;
  localparam int MAG_W = $clog2(MAGS);
  localparam int MULT_W = R_W + 3;
  localparam int ACC_W = MULT_W + $clog2(NUM_LEVELS) + 1;
  localparam int THRESHOLD_W = R_W + 4;
  localparam int THRESHOLDS = 2 * PAM_MAX - 1;
  localparam int B_MAX = (1 << (B_W - 1)) - 1;
  localparam int SQUARE_W = 2 * B_W - 2;
  localparam int PRODUCT_W = B_W + R_W;
  localparam int NARROW_W = METRIC_W + METRIC_SHIFT;
  localparam int ROUND_BIAS = 1 << (METRIC_SHIFT - 1);
  // |b - s r_d| < 2^(B_W+2), so its square plus the scaled parent metric fits
  localparam int SUM_W = 2 * (B_W + 2) + 1;

  if (STAGE < 0 || STAGE >= NUM_LEVELS) begin : g_bad_stage
    $error("jmd_lvl STAGE out of range");
  end

  // Magnitude code (|s| - 1) / 2 of an odd symbol
  function automatic logic [MAG_W-1:0] sym_mag(input logic [SYM_W-1:0] sym);
    sym_mag = sym[SYM_W-1] ? ~sym[MAG_W:1] : sym[MAG_W:1];
  endfunction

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

  // Frame pipeline
  logic                                                         head_valid_r;
  vec_tag_t                                                     head_tag_r;
  logic        [     Z_ROWS-1:0][        Z_W-1:0]               head_z_r;
  logic        [        Z_W-1:0]                                head_row_z_r;
  logic                                                         frame2_r;
  logic                                                         frame3_r;
  logic                                                         frame4_r;
  logic                                                         valid_r;

  // Parent lanes
  logic        [K_PER_CYCLE-1:0]                                par1_valid_r;
  logic        [K_PER_CYCLE-1:0][   METRIC_W-1:0]               par1_metric_r;
  logic        [K_PER_CYCLE-1:0][PATH_LEVELS-1:0][   SYM_W-1:0] par1_path_r;
  logic        [K_PER_CYCLE-1:0]                                par2_valid_r;
  logic        [K_PER_CYCLE-1:0][   METRIC_W-1:0]               par2_metric_r;
  logic        [K_PER_CYCLE-1:0][PATH_LEVELS-1:0][   MAG_W-1:0] par2_mag_r;
  logic        [K_PER_CYCLE-1:0][PATH_LEVELS-1:0]               par2_neg_r;
  logic        [K_PER_CYCLE-1:0][PATH_LEVELS-1:0]               par2_zero_r;
  logic        [K_PER_CYCLE-1:0]                                par3_valid_r;
  logic        [K_PER_CYCLE-1:0][   METRIC_W-1:0]               par3_metric_r;
  logic        [K_PER_CYCLE-1:0][        B_W-1:0]               b_r;
  logic        [K_PER_CYCLE-1:0][   METRIC_W-1:0]               par4_metric_r;
  logic        [K_PER_CYCLE-1:0][   SQUARE_W-1:0]               square_r;
  logic        [K_PER_CYCLE-1:0][  PRODUCT_W-1:0]               product_r;
  logic        [K_PER_CYCLE-1:0][   CHILDREN-1:0]               child_valid_r;
  logic        [K_PER_CYCLE-1:0][   CHILDREN-1:0][   SYM_W-1:0] child_sym_r;
  logic        [K_PER_CYCLE-1:0][   CHILDREN-1:0][   MAG_W-1:0] child_mag_r;
  logic        [K_PER_CYCLE-1:0][   CHILDREN-1:0]               child_zero_r;
  logic        [K_PER_CYCLE-1:0][   CHILDREN-1:0][         1:0] child_sub_r;

  // Row of the frame, staged for the three stages that use it
  logic signed [        Z_W-1:0]                                z_a_r;
  logic        [PATH_LEVELS-1:0][       MAGS-1:0][  MULT_W-1:0] u_mult_a_r;
  logic        [        R_W-1:0]                                rd_a_r;
  logic        [       R2_W-1:0]                                rd2_a_r;
  logic                                                         pass_a_r;
  mod_e                                                         mod_a_r;
  kmode_e                                                       k_a_r;
  logic        [ THRESHOLDS-1:0][THRESHOLD_W-1:0]               threshold_b_r;
  logic        [        R_W-1:0]                                rd_b_r;
  logic        [       R2_W-1:0]                                rd2_b_r;
  logic                                                         pass_b_r;
  mod_e                                                         mod_b_r;
  kmode_e                                                       k_b_r;
  logic        [       MAGS-1:0][      SUM_W-1:0]               rd2_mult_c_r;

  logic        [K_PER_CYCLE-1:0][        B_W-1:0]               b_nxt;
  logic        [K_PER_CYCLE-1:0][   SQUARE_W-1:0]               square_nxt;
  logic        [K_PER_CYCLE-1:0][  PRODUCT_W-1:0]               product_nxt;
  logic        [K_PER_CYCLE-1:0][   CHILDREN-1:0]               child_valid_nxt;
  logic        [K_PER_CYCLE-1:0][   CHILDREN-1:0][   SYM_W-1:0] child_sym_nxt;
  logic        [K_PER_CYCLE-1:0][   CHILDREN-1:0][   MAG_W-1:0] child_mag_nxt;
  logic        [K_PER_CYCLE-1:0][   CHILDREN-1:0]               child_zero_nxt;
  logic        [K_PER_CYCLE-1:0][   CHILDREN-1:0][         1:0] child_sub_nxt;
  logic        [K_PER_CYCLE-1:0][   CHILDREN-1:0][METRIC_W-1:0] metric_nxt;
  logic        [PATH_LEVELS-1:0][       MAGS-1:0][  MULT_W-1:0] u_mult_nxt;
  logic        [ THRESHOLDS-1:0][THRESHOLD_W-1:0]               threshold_nxt;
  logic        [       MAGS-1:0][      SUM_W-1:0]               rd2_mult_nxt;

  // Row read
  assign o_row_rd = i_valid;
  assign o_row_rd_ctx = i_tag.ctx;
  assign o_row_rd_bank = i_tag.bank;
  assign o_row_rd_last = i_tag.blk_last;

  // Valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      frame2_r     <= 1'b0;
      frame3_r     <= 1'b0;
      frame4_r     <= 1'b0;
      valid_r      <= 1'b0;
    end else begin
      head_valid_r <= i_valid;
      frame2_r     <= head_valid_r;
      frame3_r     <= frame2_r;
      frame4_r     <= frame3_r;
      valid_r      <= frame4_r;
    end
  end

  // Input register
  always_ff @(posedge i_clk) begin
    head_tag_r   <= i_tag;
    head_row_z_r <= i_z[ROW];
    for (int lane = 0; lane < K_PER_CYCLE; lane++) begin
      par1_valid_r[lane]  <= i_surv[lane].valid;
      par1_metric_r[lane] <= i_surv[lane].metric;
      for (int l = 0; l < PATH_LEVELS; l++) begin
        par1_path_r[lane][l] <= (STAGE > 0) ? i_surv[lane].sym[(ROW+1+l)%NUM_LEVELS] : '0;
      end
    end
  end

  // The rows below go on, held for the frame
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int l = 0; l < Z_ROWS; l++) begin
        head_z_r[l] <= (l < ROW) ? i_z[l] : '0;
      end
    end
  end

  // Rows above this one are used up
  logic unused_z;
  if (ROW < NUM_LEVELS - 1) begin : g_used_z
    assign unused_z = ^i_z[NUM_LEVELS-1:ROW+1];
  end else begin : g_no_used_z
    assign unused_z = 1'b0;
  end

  assign o_head_valid = head_valid_r;
  assign o_head_tag = head_tag_r;
  assign o_head_z = head_z_r;
  assign o_path = par1_path_r;

  // Symbol decode
  always_ff @(posedge i_clk) begin
    par2_valid_r  <= par1_valid_r;
    par2_metric_r <= par1_metric_r;
    for (int lane = 0; lane < K_PER_CYCLE; lane++) begin
      for (int l = 0; l < PATH_LEVELS; l++) begin
        par2_mag_r[lane][l]  <= sym_mag(par1_path_r[lane][l]);
        par2_neg_r[lane][l]  <= par1_path_r[lane][l][SYM_W-1];
        par2_zero_r[lane][l] <= par1_path_r[lane][l] == '0;
      end
    end
  end

  // Row multiples u, 3u, 5u, 7u for the levels above
  always_comb begin
    for (int l = 0; l < PATH_LEVELS; l++) begin
      logic signed [MULT_W-1:0] u;
      u = MULT_W'(signed'(i_row_rd_data.u[(ROW+1+l)%NUM_LEVELS]));
      u_mult_nxt[l][0] = u;
      u_mult_nxt[l][1] = (u <<< 1) + u;
      u_mult_nxt[l][2] = (u <<< 2) + u;
      u_mult_nxt[l][3] = (u <<< 3) - u;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_valid_r) begin
      z_a_r      <= head_row_z_r;
      u_mult_a_r <= u_mult_nxt;
      rd_a_r     <= i_row_rd_data.rd;
      rd2_a_r    <= i_row_rd_data.rd2;
      pass_a_r   <= ROW >= 2 * int'(head_tag_r.nt);
      mod_a_r    <= head_tag_r.mod;
      k_a_r      <= head_tag_r.k;
    end
  end

  // Interference cancellation: b = SAT(z_r - sum of s_j u_j)
  always_comb begin
    for (int lane = 0; lane < K_PER_CYCLE; lane++) begin
      logic signed [ACC_W-1:0] acc;
      acc = ACC_W'(z_a_r);
      for (int l = 0; l < STAGE; l++) begin
        logic [MULT_W-1:0] mult;
        logic [MULT_W-1:0] term;
        mult = u_mult_a_r[l][par2_mag_r[lane][l]];
        if (par2_zero_r[lane][l]) begin
          term = '0;
        end else begin
          term = par2_neg_r[lane][l] ? mult : ~mult;
        end
        acc = acc + ACC_W'(signed'(term)) + ACC_W'(!par2_zero_r[lane][l] && !par2_neg_r[lane][l]);
      end
      if (pass_a_r) begin
        b_nxt[lane] = '0;
      end else if (acc > ACC_W'(B_MAX)) begin
        b_nxt[lane] = B_W'(B_MAX);
      end else if (acc < -ACC_W'(B_MAX)) begin
        b_nxt[lane] = B_W'(-B_MAX);
      end else begin
        b_nxt[lane] = acc[B_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    par3_valid_r  <= par2_valid_r;
    par3_metric_r <= par2_metric_r;
    b_r           <= b_nxt;
  end

  // Thresholds k r_d for k = -7 .. 7
  always_comb begin
    logic signed [THRESHOLD_W-1:0] rd;
    logic signed [THRESHOLD_W-1:0] rd3;
    logic signed [THRESHOLD_W-1:0] pos [PAM_MAX];
    rd = THRESHOLD_W'(rd_a_r);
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
    if (frame2_r) begin
      threshold_b_r <= threshold_nxt;
      rd_b_r        <= rd_a_r;
      rd2_b_r       <= rd2_a_r;
      pass_b_r      <= pass_a_r;
      mod_b_r       <= mod_a_r;
      k_b_r         <= k_a_r;
    end
  end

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
      b = signed'(b_r[lane]);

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
          child_valid_nxt[lane][c] = par3_valid_r[lane] && c == 0;
        end else begin
          child_sym_nxt[lane][c]   = child_sym(c, nearest, up, pam);
          child_valid_nxt[lane][c] = par3_valid_r[lane] && c < int'(count);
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
    par4_metric_r <= par3_metric_r;
    square_r      <= square_nxt;
    product_r     <= product_nxt;
    child_valid_r <= child_valid_nxt;
    child_sym_r   <= child_sym_nxt;
    child_mag_r   <= child_mag_nxt;
    child_zero_r  <= child_zero_nxt;
    child_sub_r   <= child_sub_nxt;
  end

  // rd2 multiples for |s| = 1, 3, 5, 7
  always_comb begin
    logic [SUM_W-1:0] rd2;
    rd2 = SUM_W'(rd2_b_r);
    rd2_mult_nxt[0] = rd2;
    rd2_mult_nxt[1] = (rd2 << 3) + rd2;
    rd2_mult_nxt[2] = (rd2 << 4) + (rd2 << 3) + rd2;
    rd2_mult_nxt[3] = (rd2 << 5) + (rd2 << 4) + rd2;
  end

  always_ff @(posedge i_clk) begin
    if (frame3_r) begin
      rd2_mult_c_r <= rd2_mult_nxt;
    end
  end

  // Child metric SATU((64 m_p + 32 + (b - s r_d)^2) >> 6, 22). Adding the
  // parent metric before the shift gives the same result as saturating the
  // increment first, because an increment that saturates also saturates the
  // sum.
  always_comb begin
    for (int lane = 0; lane < K_PER_CYCLE; lane++) begin
      logic signed [SUM_W-1:0] br;
      br = SUM_W'(signed'(product_r[lane]));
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
        mag  = child_mag_r[lane][c];
        sub1 = child_sub_r[lane][c][0];
        sub2 = child_sub_r[lane][c][1];
        if (child_zero_r[lane][c]) begin
          square_term = '0;
          t1 = '0;
          t2 = '0;
        end else begin
          square_term = rd2_mult_c_r[mag];
          t1 = br <<< (mag + 1);
          t2 = (mag == 0) ? '0 : br <<< 1;
        end

        sum = SUM_W'({par4_metric_r[lane], METRIC_SHIFT'(ROUND_BIAS + int'(sub1) + int'(sub2))}) +
            SUM_W'(square_r[lane]) + square_term + (sub1 ? ~t1 : t1) + (sub2 ? ~t2 : t2);
        metric_nxt[lane][c] = (sum[SUM_W-1:NARROW_W] != '0) ? METRIC_SAT :
            sum[NARROW_W-1:METRIC_SHIFT];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_child_valid  <= child_valid_r;
    o_child_sym    <= child_sym_r;
    o_child_metric <= metric_nxt;
  end

  assign o_valid = valid_r;

`ifndef SYNTHESIS
  logic in_beat;
  logic out_beat;
  logic [2:0] out_beats_r;
  logic row_ok;
  logic path_ok;
  logic lists_ok;

  assign in_beat = i_valid || head_valid_r || frame2_r || frame3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_beats_r <= '0;
    end else begin
      out_beats_r <= {out_beats_r[1:0], valid_r};
    end
  end

  assign out_beat = valid_r || out_beats_r != '0;

  // r_d fits R_W - 1 bits and rd2 is its square
  assign row_ok = !i_row_rd_data.rd[R_W-1] &&
      i_row_rd_data.rd2 == R2_W'(i_row_rd_data.rd) * R2_W'(i_row_rd_data.rd);

  // Valid parents carry odd symbols or zero on the levels above
  always_comb begin
    path_ok = 1'b1;
    for (int lane = 0; lane < K_PER_CYCLE; lane++) begin
      for (int l = ROW + 1; l < NUM_LEVELS; l++) begin
        if (i_surv[lane].valid && !i_surv[lane].sym[l][0] && i_surv[lane].sym[l] != '0) begin
          path_ok = 1'b0;
        end
      end
    end
  end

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

  a_frame_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> !(head_valid_r || frame2_r || frame3_r));
  a_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid_r |-> row_ok);
  a_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_beat |-> path_ok);
  a_lists_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_beat |-> lists_ok);
  a_out_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> out_beats_r == '0);
`endif

endmodule
