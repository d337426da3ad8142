// Accumulators of the QR column reductions. The adder tree sums of every
// column slot are added up over the chunks of an operation: R entries start
// from the rounding offset and are saturated to QR_R_W a cycle after their
// last chunk, and norms go out to jmd_sqrd_ctrl after their last chunk.
module jmd_sqrd_accum #(
    localparam int NT_MAX    = jmd_pkg::NT_MAX,
    localparam int LANE_COLS = jmd_pkg::QR_CMUL / NT_MAX,
    localparam int COL_W     = $clog2(NT_MAX),
    localparam int GROUPS    = NT_MAX / LANE_COLS,
    localparam int GROUP_W   = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int R_W       = jmd_pkg::QR_R_W,
    localparam int NORM_W    = jmd_pkg::QR_NORM_W,
    localparam int ACC_W     = jmd_pkg::QR_ACC_W
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // R reduction
    input  logic                        i_r_step,
    input  logic                        i_r_done,
    input  logic                        i_r_first,
    input  logic        [  GROUP_W-1:0] i_r_group,
    input  logic        [    COL_W-1:0] i_r_row,
    input  logic        [    COL_W-1:0] i_r_col      [LANE_COLS],
    input  logic        [LANE_COLS-1:0] i_r_col_valid,
    input  logic signed [    ACC_W-1:0] i_r_sum_re   [LANE_COLS],
    input  logic signed [    ACC_W-1:0] i_r_sum_im   [LANE_COLS],
    // norm reduction
    input  logic                        i_n_step,
    input  logic                        i_n_done,
    input  logic                        i_n_first,
    input  logic        [    COL_W-1:0] i_n_col      [LANE_COLS],
    input  logic        [LANE_COLS-1:0] i_n_col_valid,
    input  logic signed [    ACC_W-1:0] i_n_sum      [LANE_COLS],
    // finished R entries of a group
    output logic                        o_r_write,
    output logic        [  GROUP_W-1:0] o_r_group,
    output logic        [    COL_W-1:0] o_r_row,
    output logic        [    COL_W-1:0] o_r_col      [LANE_COLS],
    output logic        [LANE_COLS-1:0] o_r_col_valid,
    output logic signed [      R_W-1:0] o_r_re       [LANE_COLS],
    output logic signed [      R_W-1:0] o_r_im       [LANE_COLS],
    // finished norms
    output logic                        o_n_valid,
    output logic        [   NORM_W-1:0] o_norm       [LANE_COLS],
    output logic        [    COL_W-1:0] o_n_col      [LANE_COLS],
    output logic        [LANE_COLS-1:0] o_n_col_valid
);

  import jmd_pkg::*;

  localparam int R_ROUND = Q_FRAC - 1;

  function automatic logic signed [R_W-1:0] r_saturate(input logic signed [ACC_W-1:0] sum);
    logic signed [ACC_W-1:0] shifted;
    logic signed [ACC_W-1:0] limit;
    shifted = sum >>> (R_ROUND + 1);
    limit   = ACC_W'((1 << (R_W - 1)) - 1);
    if (shifted > limit) begin
      return R_W'(limit);
    end else if (shifted < -limit) begin
      return -R_W'(limit);
    end else begin
      return shifted[R_W-1:0];
    end
  endfunction

  logic signed [ACC_W-1:0] acc_re_r    [LANE_COLS];
  logic signed [ACC_W-1:0] acc_im_r    [LANE_COLS];
  logic signed [ACC_W-1:0] acc_n_r     [LANE_COLS];
  logic signed [ACC_W-1:0] r_sum_re    [LANE_COLS];
  logic signed [ACC_W-1:0] r_sum_im    [LANE_COLS];
  logic signed [ACC_W-1:0] n_sum       [LANE_COLS];
  logic signed [ACC_W-1:0] r_final_re_r[LANE_COLS];
  logic signed [ACC_W-1:0] r_final_im_r[LANE_COLS];

  for (genvar s = 0; s < LANE_COLS; s++) begin : g_col
    // The first chunk of R starts from 2^13, the rounding offset
    assign r_sum_re[s] = (i_r_first ? ACC_W'(1 << R_ROUND) : acc_re_r[s]) + i_r_sum_re[s];
    assign r_sum_im[s] = (i_r_first ? ACC_W'(1 << R_ROUND) : acc_im_r[s]) + i_r_sum_im[s];
    assign n_sum[s] = (i_n_first ? '0 : acc_n_r[s]) + i_n_sum[s];
    assign o_r_re[s] = r_saturate(r_final_re_r[s]);
    assign o_r_im[s] = r_saturate(r_final_im_r[s]);

    always_ff @(posedge i_clk) begin
      if (i_r_step) begin
        acc_re_r[s] <= r_sum_re[s];
        acc_im_r[s] <= r_sum_im[s];
      end
      if (i_r_done) begin
        r_final_re_r[s] <= r_sum_re[s];
        r_final_im_r[s] <= r_sum_im[s];
      end
      if (i_n_step) begin
        acc_n_r[s] <= n_sum[s];
      end
    end
  end

  // Finished R entries are saturated and written a cycle after the last
  // chunk is summed, so the wide sum and the saturation sit in separate
  // stages
  logic                 r_write_r;
  logic [  GROUP_W-1:0] r_group_r;
  logic [    COL_W-1:0] r_row_r;
  logic [    COL_W-1:0] r_col_r       [LANE_COLS];
  logic [LANE_COLS-1:0] r_col_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_write_r <= 1'b0;
    end else begin
      r_write_r <= i_r_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_r_done) begin
      r_group_r     <= i_r_group;
      r_row_r       <= i_r_row;
      r_col_r       <= i_r_col;
      r_col_valid_r <= i_r_col_valid;
    end
  end

  assign o_r_write     = r_write_r;
  assign o_r_group     = r_group_r;
  assign o_r_row       = r_row_r;
  assign o_r_col       = r_col_r;
  assign o_r_col_valid = r_col_valid_r;

  // Norms out
  logic                 n_valid_r;
  logic [   NORM_W-1:0] norm_r        [LANE_COLS];
  logic [    COL_W-1:0] n_col_r       [LANE_COLS];
  logic [LANE_COLS-1:0] n_col_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n_valid_r <= 1'b0;
    end else begin
      n_valid_r <= i_n_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_n_done) begin
      for (int s = 0; s < LANE_COLS; s++) begin
        norm_r[s]  <= NORM_W'(n_sum[s]);
        n_col_r[s] <= i_n_col[s];
      end
      n_col_valid_r <= i_n_col_valid;
    end
  end

  assign o_n_valid     = n_valid_r;
  assign o_norm        = norm_r;
  assign o_n_col       = n_col_r;
  assign o_n_col_valid = n_col_valid_r;

endmodule
