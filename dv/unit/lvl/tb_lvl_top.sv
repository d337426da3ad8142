// Level stage (jmd_level) with a row store model for the C++ testbench. The store
// holds one row per (context, bank), written by the testbench, and answers a
// read in the next cycle like the channel-state store does.
module tb_lvl_top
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
    input  logic                                i_wr_valid,
    input  logic     [      CTX_W-1:0]          i_wr_ctx,
    input  logic                                i_wr_bank,
    input  r_row_t                              i_wr_row,
    output logic                                o_row_rd,
    output logic     [      CTX_W-1:0]          o_row_rd_ctx,
    output logic                                o_row_rd_bank,
    output logic                                o_row_rd_last,
    output logic                                o_valid,
    output vec_tag_t                            o_tag,
    output logic     [ NUM_LEVELS-1:0][Z_W-1:0] o_z,
    output surv_t    [K_PER_CYCLE-1:0]          o_surv
);

  r_row_t store_r       [NUM_CTX][2];
  r_row_t row_rd_data_r;

  // Row store
  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      store_r[i_wr_ctx][i_wr_bank] <= i_wr_row;
    end
    if (o_row_rd) begin
      row_rd_data_r <= store_r[o_row_rd_ctx][o_row_rd_bank];
    end
  end

  jmd_level #(
      .STAGE(STAGE)
  ) u_level (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_tag        (i_tag),
      .i_z          (i_z),
      .i_surv       (i_surv),
      .o_row_rd     (o_row_rd),
      .o_row_rd_ctx (o_row_rd_ctx),
      .o_row_rd_bank(o_row_rd_bank),
      .o_row_rd_last(o_row_rd_last),
      .i_row_rd_data(row_rd_data_r),
      .o_valid      (o_valid),
      .o_tag        (o_tag),
      .o_z          (o_z),
      .o_surv       (o_surv)
  );

endmodule
