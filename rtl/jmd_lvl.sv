// Level stage front end for real row NUM_LEVELS-1-STAGE. Each cycle of the
// frame brings K_PER_CYCLE parents, and five cycles later each parent's
// children leave with their metrics, sorted. The work is split along the
// pipeline into interference cancellation (three register stages), the
// nearest point and Schnorr-Euchner order with the products b^2 and b rd (one
// stage) and the child metrics (one stage), and this module only wires them.
module jmd_lvl
  import jmd_pkg::*;
#(
    parameter  int STAGE       = 0,
    localparam int PATH_LEVELS = (STAGE > 0) ? STAGE : 1,
    localparam int Z_ROWS      = (STAGE < NUM_LEVELS - 1) ? NUM_LEVELS - 1 - STAGE : 1,
    localparam int CHILDREN    = LVL_CHILDREN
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

  // Cancellation to enumeration
  logic                                                       cancel_row_valid;
  logic   [        R_W-1:0]                                   cancel_rd;
  logic   [       R2_W-1:0]                                   cancel_rd2;
  logic                                                       cancel_pass;
  mod_e                                                       cancel_mod;
  kmode_e                                                     cancel_k;
  logic   [K_PER_CYCLE-1:0]                                   cancel_parent_valid;
  logic   [K_PER_CYCLE-1:0][     METRIC_W-1:0]                cancel_parent_metric;
  logic   [K_PER_CYCLE-1:0][          B_W-1:0]                cancel_residual;

  // Enumeration to metrics
  logic                                                       enumerate_row_valid;
  logic   [K_PER_CYCLE-1:0][     METRIC_W-1:0]                enumerate_parent_metric;
  logic   [K_PER_CYCLE-1:0][ LVL_SQUARE_W-1:0]                enumerate_square;
  logic   [K_PER_CYCLE-1:0][LVL_PRODUCT_W-1:0]                enumerate_product;
  logic   [K_PER_CYCLE-1:0][     CHILDREN-1:0]                enumerate_child_valid;
  logic   [K_PER_CYCLE-1:0][     CHILDREN-1:0][    SYM_W-1:0] enumerate_child_sym;
  logic   [K_PER_CYCLE-1:0][     CHILDREN-1:0][LVL_MAG_W-1:0] enumerate_child_mag;
  logic   [K_PER_CYCLE-1:0][     CHILDREN-1:0]                enumerate_child_zero;
  logic   [K_PER_CYCLE-1:0][     CHILDREN-1:0][          1:0] enumerate_child_sub;

  jmd_lvl_cancel #(
      .STAGE(STAGE)
  ) u_cancel (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (i_valid),
      .i_tag          (i_tag),
      .i_z            (i_z),
      .i_surv         (i_surv),
      .o_row_rd       (o_row_rd),
      .o_row_rd_ctx   (o_row_rd_ctx),
      .o_row_rd_bank  (o_row_rd_bank),
      .o_row_rd_last  (o_row_rd_last),
      .i_row_rd_data  (i_row_rd_data),
      .o_head_valid   (o_head_valid),
      .o_head_tag     (o_head_tag),
      .o_head_z       (o_head_z),
      .o_path         (o_path),
      .o_row_valid    (cancel_row_valid),
      .o_rd           (cancel_rd),
      .o_rd2          (cancel_rd2),
      .o_pass         (cancel_pass),
      .o_mod          (cancel_mod),
      .o_k            (cancel_k),
      .o_parent_valid (cancel_parent_valid),
      .o_parent_metric(cancel_parent_metric),
      .o_residual     (cancel_residual)
  );

  jmd_lvl_enumerate u_enumerate (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_row_valid    (cancel_row_valid),
      .i_rd           (cancel_rd),
      .i_pass         (cancel_pass),
      .i_mod          (cancel_mod),
      .i_k            (cancel_k),
      .i_parent_valid (cancel_parent_valid),
      .i_parent_metric(cancel_parent_metric),
      .i_residual     (cancel_residual),
      .o_row_valid    (enumerate_row_valid),
      .o_parent_metric(enumerate_parent_metric),
      .o_square       (enumerate_square),
      .o_product      (enumerate_product),
      .o_child_valid  (enumerate_child_valid),
      .o_child_sym    (enumerate_child_sym),
      .o_child_mag    (enumerate_child_mag),
      .o_child_zero   (enumerate_child_zero),
      .o_child_sub    (enumerate_child_sub)
  );

  jmd_lvl_metric u_metric (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd2_valid    (cancel_row_valid),
      .i_rd2          (cancel_rd2),
      .i_row_valid    (enumerate_row_valid),
      .i_parent_metric(enumerate_parent_metric),
      .i_square       (enumerate_square),
      .i_product      (enumerate_product),
      .i_child_valid  (enumerate_child_valid),
      .i_child_sym    (enumerate_child_sym),
      .i_child_mag    (enumerate_child_mag),
      .i_child_zero   (enumerate_child_zero),
      .i_child_sub    (enumerate_child_sub),
      .o_valid        (o_valid),
      .o_child_valid  (o_child_valid),
      .o_child_metric (o_child_metric),
      .o_child_sym    (o_child_sym)
  );

endmodule
