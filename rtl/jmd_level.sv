// Level stage: jmd_lvl feeding jmd_bmrg, with the outside ports of the pair
module jmd_level
  import jmd_pkg::*;
#(
    parameter int STAGE = 0
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_valid,
    input  vec_tag_t                            i_tag,
    input  logic     [ NUM_LEVELS-1:0][Z_W-1:0] i_z,
    input  surv_t    [K_PER_CYCLE-1:0]          i_surv,
    output logic                                o_row_rd,
    output logic     [      CTX_W-1:0]          o_row_rd_ctx,
    output logic                                o_row_rd_bank,
    output logic                                o_row_rd_last,
    input  r_row_t                              i_row_rd_data,
    output logic                                o_valid,
    output vec_tag_t                            o_tag,
    output logic     [ NUM_LEVELS-1:0][Z_W-1:0] o_z,
    output surv_t    [K_PER_CYCLE-1:0]          o_surv
);

  localparam int PATH_LEVELS = (STAGE > 0) ? STAGE : 1;
  localparam int Z_ROWS = (STAGE < NUM_LEVELS - 1) ? NUM_LEVELS - 1 - STAGE : 1;
  localparam int CHILDREN = (K_MAX < 1 << (BITS_MAX / 2)) ? K_MAX : 1 << (BITS_MAX / 2);

  logic                                                      head_valid;
  vec_tag_t                                                  head_tag;
  logic     [     Z_ROWS-1:0][        Z_W-1:0]               head_z;
  logic     [K_PER_CYCLE-1:0][PATH_LEVELS-1:0][   SYM_W-1:0] path;
  logic                                                      child_frame;
  logic     [K_PER_CYCLE-1:0][   CHILDREN-1:0]               child_valid;
  logic     [K_PER_CYCLE-1:0][   CHILDREN-1:0][METRIC_W-1:0] child_metric;
  logic     [K_PER_CYCLE-1:0][   CHILDREN-1:0][   SYM_W-1:0] child_sym;

  jmd_lvl #(
      .STAGE(STAGE)
  ) u_lvl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid),
      .i_tag         (i_tag),
      .i_z           (i_z),
      .i_surv        (i_surv),
      .o_row_rd      (o_row_rd),
      .o_row_rd_ctx  (o_row_rd_ctx),
      .o_row_rd_bank (o_row_rd_bank),
      .o_row_rd_last (o_row_rd_last),
      .i_row_rd_data (i_row_rd_data),
      .o_head_valid  (head_valid),
      .o_head_tag    (head_tag),
      .o_head_z      (head_z),
      .o_path        (path),
      .o_valid       (child_frame),
      .o_child_valid (child_valid),
      .o_child_metric(child_metric),
      .o_child_sym   (child_sym)
  );

  jmd_bmrg #(
      .STAGE(STAGE)
  ) u_bmrg (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_head_valid  (head_valid),
      .i_head_tag    (head_tag),
      .i_head_z      (head_z),
      .i_path        (path),
      .i_valid       (child_frame),
      .i_child_valid (child_valid),
      .i_child_metric(child_metric),
      .i_child_sym   (child_sym),
      .o_valid       (o_valid),
      .o_tag         (o_tag),
      .o_z           (o_z),
      .o_surv        (o_surv)
  );

endmodule
