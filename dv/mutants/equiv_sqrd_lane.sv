// Exhaustive comparison of the q products of jmd_sqrd_lane against a mutant
// copy of it
//
// The mutant runner renames the mutated module to jmd_sqrd_lane_mutant. For
// every normalized mantissa and shift a column norm can have, we take the root
// from jmd_rsqrt and the largest entry of either sign that norm allows, and
// steer them into both lanes as jmd_sqrd_operand does for a q product. The product
// grows with the entry, so the largest one bounds what the q saturation
// compare can ever see.
module equiv_sqrd_lane;
  import jmd_pkg::*;

  timeunit 1ns; timeprecision 10ps;

  localparam int X_W = QR_A_W;
  localparam int Y_W = QR_R_W;
  localparam int SUM_W = 40;
  localparam logic [2:0] OP_Q = 3'd3;
  localparam longint Q_LIMIT = (longint'(1) << Q_W) - 1;
  localparam longint Q_FLOOR = -(longint'(1) << Q_W);
  localparam longint Q_MAX = (longint'(1) << (Q_W - 1)) - 1;
  localparam longint ENTRY_MAX = (longint'(1) << (X_W - 1)) - 1;

  logic                 clk;
  logic                 rst_n;
  logic                 x_valid;
  logic [QR_NORM_W-1:0] x;
  logic                 root_valid;
  logic [          5:0] sh;
  logic [    RSQ_W-1:0] unused_f;
  logic [    RSQ_W-1:0] y1;
  logic                 unused_tag;

  logic        [      2:0] op;
  logic signed [  X_W-1:0] lane_x       [4];
  logic signed [  Y_W-1:0] lane_y       [4];
  logic        [      2:0] shift;
  logic signed [  X_W-1:0] rnd_gold     [4];
  logic signed [  X_W-1:0] rnd_mutant   [4];
  logic signed [SUM_W-1:0] unused_sum   [2][3];
  logic signed [  X_W-1:0] unused_upd   [2][2];

  longint cases;
  longint largest;
  int     errors;

  initial clk = 1'b0;
  always #1.25 clk = !clk;

  jmd_rsqrt u_rsqrt (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(x_valid),
      .i_x    (x),
      .i_tag  (1'b0),
      .o_valid(root_valid),
      .o_sh   (sh),
      .o_f    (unused_f),
      .o_y1   (y1),
      .o_tag  (unused_tag)
  );

  jmd_sqrd_lane #(
      .X_W  (X_W),
      .Y_W  (Y_W),
      .A_W  (QR_A_W),
      .SUM_W(SUM_W)
  ) u_gold (
      .i_clk      (clk),
      .i_op       (op),
      .i_x        (lane_x),
      .i_y        (lane_y),
      .i_a_re     ('0),
      .i_a_im     ('0),
      .i_shift    (shift),
      .o_rnd      (rnd_gold),
      .o_sum_re   (unused_sum[0][0]),
      .o_sum_im   (unused_sum[0][1]),
      .o_upd_re   (unused_upd[0][0]),
      .o_upd_im   (unused_upd[0][1]),
      .o_norm_part(unused_sum[0][2])
  );

  jmd_sqrd_lane_mutant #(
      .X_W  (X_W),
      .Y_W  (Y_W),
      .A_W  (QR_A_W),
      .SUM_W(SUM_W)
  ) u_mutant (
      .i_clk      (clk),
      .i_op       (op),
      .i_x        (lane_x),
      .i_y        (lane_y),
      .i_a_re     ('0),
      .i_a_im     ('0),
      .i_shift    (shift),
      .o_rnd      (rnd_mutant),
      .o_sum_re   (unused_sum[1][0]),
      .o_sum_im   (unused_sum[1][1]),
      .o_upd_re   (unused_upd[1][0]),
      .o_upd_im   (unused_upd[1][1]),
      .o_norm_part(unused_sum[1][2])
  );

  // q = SAT(RND(a y1, 20 - sh/2), 16) as the arithmetic rules give it
  function automatic longint expected_q(longint entry);
    longint product;
    longint shifted;
    product = entry * longint'(y1);
    shifted = product >>> (19 - sh / 2);
    if (shifted > largest) begin
      largest = shifted;
    end
    if (shifted >= Q_LIMIT) begin
      return Q_MAX;
    end else if (shifted <= Q_FLOOR) begin
      return -Q_MAX;
    end
    return (shifted + 1) >>> 1;
  endfunction

  task automatic one_case(input logic [QR_NORM_W-1:0] low, input longint high);
    longint root;
    longint entry[4];

    // Largest entries of either sign whose square fits the norm
    root = longint'($sqrt(real'(high)));
    while (root * root > high) root--;
    while ((root + 1) * (root + 1) <= high) root++;
    entry[0] = (root > ENTRY_MAX) ? ENTRY_MAX : root;
    entry[1] = (root > ENTRY_MAX + 1) ? -(ENTRY_MAX + 1) : -root;
    entry[2] = entry[0] / 2;
    entry[3] = -entry[0] / 2;

    x_valid <= 1'b1;
    x <= low;
    @(posedge clk);
    x_valid <= 1'b0;
    while (!root_valid) @(posedge clk);

    // Steering of jmd_sqrd_operand and jmd_sqrd_ctrl for a q product
    op <= OP_Q;
    shift <= sh[5:3];
    for (int m = 0; m < 4; m++) begin
      lane_x[m] <= X_W'(entry[m]);
      lane_y[m] <= Y_W'(longint'(y1) << sh[2:1]);
    end
    repeat (3) @(posedge clk);
    cases++;
    for (int m = 0; m < 4; m++) begin
      if (longint'(rnd_gold[m]) != expected_q(entry[m])) begin
        if (errors < 10) $display("FAIL equiv: norm %0d entry %0d gives q %0d, expected %0d",
                                  high, entry[m], rnd_gold[m], expected_q(entry[m]));
        errors++;
      end
      if (rnd_gold[m] != rnd_mutant[m]) begin
        if (errors < 10) $display("FAIL equiv: norm %0d entry %0d gives q %0d, mutant %0d",
                                  high, entry[m], rnd_gold[m], rnd_mutant[m]);
        errors++;
      end
    end
  endtask

  // Every (shift, mantissa) pair the root can see, by its smallest and
  // largest norm
  initial begin
    logic [QR_NORM_W-1:0] low;
    longint high;

    rst_n = 1'b0;
    x_valid = 1'b0;
    x = '0;
    op = '0;
    shift = '0;
    lane_x = '{default: '0};
    lane_y = '{default: '0};
    cases = 0;
    largest = 0;
    errors = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int step = 0; step < QR_NORM_W; step += 2) begin
      for (int mantissa = 1 << (RSQ_W - 2); mantissa < (1 << RSQ_W); mantissa++) begin
        low = QR_NORM_W'((longint'(mantissa) << (QR_NORM_W - RSQ_W)) >> step);
        if ((low << step) >> (QR_NORM_W - RSQ_W) == QR_NORM_W'(mantissa) && low >= QR_RANK_MIN) begin
          high = longint'(low);
          if (step < QR_NORM_W - RSQ_W) begin
            high += (longint'(1) << (QR_NORM_W - RSQ_W - step)) - 1;
          end
          one_case(low, high);
        end
      end
    end

    $display("equiv: %0d norms, largest doubled q %0d against the saturation bound %0d", cases,
             largest, Q_LIMIT);
    if (errors == 0 && cases > 600000) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL equiv: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
