// Front of the level stage for real row NUM_LEVELS-1-STAGE. We register the
// frame head and the parents, decode the parents' symbols on the levels above
// and cancel their interference, b = SAT(z_r - sum of s_j u_j), with
// shift-and-add multiples of the row. The multiples u, 3u, 5u and 7u are formed
// once per frame from the row read and shared by the lanes.
module jmd_lvl_cancel
  import jmd_pkg::*;
#(
    parameter  int STAGE       = 0,
    localparam int PATH_LEVELS = (STAGE > 0) ? STAGE : 1,
    localparam int Z_ROWS      = (STAGE < NUM_LEVELS - 1) ? NUM_LEVELS - 1 - STAGE : 1
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    input  logic                                                   i_valid,
    input  vec_tag_t                                               i_tag,
    input  logic     [ NUM_LEVELS-1:0][        Z_W-1:0]            i_z,
    input  surv_t    [K_PER_CYCLE-1:0]                             i_surv,
    output logic                                                   o_row_rd,
    output logic     [      CTX_W-1:0]                             o_row_rd_ctx,
    output logic                                                   o_row_rd_bank,
    output logic                                                   o_row_rd_last,
    input  r_row_t                                                 i_row_rd_data,
    // frame head and parent paths, one cycle after the input
    output logic                                                   o_head_valid,
    output vec_tag_t                                               o_head_tag,
    output logic     [     Z_ROWS-1:0][        Z_W-1:0]            o_head_z,
    output logic     [K_PER_CYCLE-1:0][PATH_LEVELS-1:0][SYM_W-1:0] o_path,
    // the frame's row, two cycles after the input and held for the frame
    output logic                                                   o_row_valid,
    output logic     [        R_W-1:0]                             o_rd,
    output logic     [       R2_W-1:0]                             o_rd2,
    output logic                                                   o_pass,
    output mod_e                                                   o_mod,
    output kmode_e                                                 o_k,
    // residuals, three cycles after the input
    output logic     [K_PER_CYCLE-1:0]                             o_parent_valid,
    output logic     [K_PER_CYCLE-1:0][   METRIC_W-1:0]            o_parent_metric,
    output logic     [K_PER_CYCLE-1:0][        B_W-1:0]            o_residual
);

  localparam int ROW = NUM_LEVELS - 1 - STAGE;
  localparam int MAGS = LVL_MAGS;
  localparam int MAG_W = LVL_MAG_W;
  localparam int MULT_W = R_W + 3;
  localparam int ACC_W = MULT_W + $clog2(NUM_LEVELS) + 1;
  localparam int B_MAX = (1 << (B_W - 1)) - 1;

  if (STAGE < 0 || STAGE >= NUM_LEVELS) begin : g_bad_stage
    $error("jmd_lvl_cancel STAGE out of range");
  end

  // Frame pipeline
  logic                                                       head_valid_r;
  vec_tag_t                                                   head_tag_r;
  logic        [     Z_ROWS-1:0][        Z_W-1:0]             head_z_r;
  logic        [        Z_W-1:0]                              head_row_z_r;
  logic                                                       frame2_r;

  // Parent lanes
  logic        [K_PER_CYCLE-1:0]                              par1_valid_r;
  logic        [K_PER_CYCLE-1:0][   METRIC_W-1:0]             par1_metric_r;
  logic        [K_PER_CYCLE-1:0][PATH_LEVELS-1:0][ SYM_W-1:0] par1_path_r;
  logic        [K_PER_CYCLE-1:0]                              par2_valid_r;
  logic        [K_PER_CYCLE-1:0][   METRIC_W-1:0]             par2_metric_r;
  logic        [K_PER_CYCLE-1:0][PATH_LEVELS-1:0][ MAG_W-1:0] par2_mag_r;
  logic        [K_PER_CYCLE-1:0][PATH_LEVELS-1:0]             par2_neg_r;
  logic        [K_PER_CYCLE-1:0][PATH_LEVELS-1:0]             par2_zero_r;
  logic        [K_PER_CYCLE-1:0]                              par3_valid_r;
  logic        [K_PER_CYCLE-1:0][   METRIC_W-1:0]             par3_metric_r;
  logic        [K_PER_CYCLE-1:0][        B_W-1:0]             b_r;

  // Row of the frame
  logic signed [        Z_W-1:0]                              z_a_r;
  logic        [PATH_LEVELS-1:0][       MAGS-1:0][MULT_W-1:0] u_mult_a_r;
  logic        [        R_W-1:0]                              rd_a_r;
  logic        [       R2_W-1:0]                              rd2_a_r;
  logic                                                       pass_a_r;
  mod_e                                                       mod_a_r;
  kmode_e                                                     k_a_r;

  logic        [K_PER_CYCLE-1:0][        B_W-1:0]             b_nxt;
  logic        [PATH_LEVELS-1:0][       MAGS-1:0][MULT_W-1:0] u_mult_nxt;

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
    end else begin
      head_valid_r <= i_valid;
      frame2_r     <= head_valid_r;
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

  assign o_row_valid = frame2_r;
  assign o_rd = rd_a_r;
  assign o_rd2 = rd2_a_r;
  assign o_pass = pass_a_r;
  assign o_mod = mod_a_r;
  assign o_k = k_a_r;

  // Interference cancellation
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

  assign o_parent_valid = par3_valid_r;
  assign o_parent_metric = par3_metric_r;
  assign o_residual = b_r;

`ifndef SYNTHESIS
  logic frame3_r;
  logic in_beat;
  logic row_ok;
  logic path_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame3_r <= 1'b0;
    end else begin
      frame3_r <= frame2_r;
    end
  end

  assign in_beat = i_valid || head_valid_r || frame2_r || frame3_r;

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

  a_frame_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> !(head_valid_r || frame2_r || frame3_r));
  a_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid_r |-> row_ok);
  a_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_beat |-> path_ok);
`endif

endmodule
