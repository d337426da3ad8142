// Issue tags of the QR datapath. Each issued operation's tag is delayed to
// the stages where its results are written: the rounded products two cycles
// after issue, the working matrix update three cycles after, and the R and
// norm reductions at the outputs of their adder trees. We decode there which
// write each stage makes.
module jmd_sqrd_tag #(
    localparam int NT_MAX      = jmd_pkg::NT_MAX,
    localparam int LANE_COLS   = jmd_pkg::QR_CMUL / NT_MAX,
    localparam int COL_W       = $clog2(NT_MAX),
    localparam int GROUPS      = NT_MAX / LANE_COLS,
    localparam int GROUP_W     = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int OP_W        = jmd_pkg::QR_OP_W,
    localparam int CHUNK_W     = jmd_pkg::QR_CHUNK_W,
    localparam int TREE_LEVELS = $clog2(NT_MAX)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // issue
    input  logic                 i_iss_valid,
    input  logic [     OP_W-1:0] i_iss_op,
    input  logic [  CHUNK_W-1:0] i_iss_chunk,
    input  logic                 i_iss_first,
    input  logic                 i_iss_last,
    input  logic [  GROUP_W-1:0] i_iss_group,
    input  logic [    COL_W-1:0] i_iss_col      [LANE_COLS],
    input  logic [LANE_COLS-1:0] i_iss_col_valid,
    input  logic [    COL_W-1:0] i_iss_step,
    // rounded products, two cycles after issue
    output logic                 o_q_write,
    output logic                 o_s_write,
    output logic [  CHUNK_W-1:0] o_prod_chunk,
    output logic                 o_prod_last,
    output logic [    COL_W-1:0] o_prod_step,
    // working matrix update, three cycles after issue
    output logic                 o_u_write,
    output logic [  CHUNK_W-1:0] o_sum_chunk,
    output logic [  GROUP_W-1:0] o_sum_group,
    output logic [    COL_W-1:0] o_sum_col      [LANE_COLS],
    output logic [LANE_COLS-1:0] o_sum_col_valid,
    // R reduction
    output logic                 o_r_step,
    output logic                 o_r_done,
    output logic                 o_r_first,
    output logic [  GROUP_W-1:0] o_r_group,
    output logic [    COL_W-1:0] o_r_row,
    output logic [    COL_W-1:0] o_r_col        [LANE_COLS],
    output logic [LANE_COLS-1:0] o_r_col_valid,
    // norm reduction
    output logic                 o_n_step,
    output logic                 o_n_done,
    output logic                 o_n_first,
    output logic [    COL_W-1:0] o_n_col        [LANE_COLS],
    output logic [LANE_COLS-1:0] o_n_col_valid
);

  import jmd_pkg::*;

  localparam int PROD_STAGE = 1;
  localparam int SUM_STAGE = 2;
  localparam int NORM_STAGE = 3;
  localparam int STAGES = NORM_STAGE + 1;

  typedef struct packed {
    logic [OP_W-1:0]                 op;
    logic [CHUNK_W-1:0]              chunk;
    logic                            first;
    logic                            last;
    logic [GROUP_W-1:0]              group;
    logic [LANE_COLS-1:0][COL_W-1:0] col;
    logic [LANE_COLS-1:0]            col_valid;
    logic [COL_W-1:0]                step;
  } tag_t;

  tag_t                   iss_tag;
  tag_t                   tag_r          [     STAGES];
  logic [     STAGES-1:0] tag_valid_r;
  tag_t                   tree_r_tag_r   [TREE_LEVELS];
  logic [TREE_LEVELS-1:0] tree_r_valid_r;
  tag_t                   tree_n_tag_r   [TREE_LEVELS];
  logic [TREE_LEVELS-1:0] tree_n_valid_r;

  always_comb begin
    iss_tag.op        = i_iss_op;
    iss_tag.chunk     = i_iss_chunk;
    iss_tag.first     = i_iss_first;
    iss_tag.last      = i_iss_last;
    iss_tag.group     = i_iss_group;
    iss_tag.col_valid = i_iss_col_valid;
    iss_tag.step      = i_iss_step;
    for (int s = 0; s < LANE_COLS; s++) begin
      iss_tag.col[s] = i_iss_col[s];
    end
  end

  // The R sums leave the lanes with the updates, the norm parts a cycle later
  always_ff @(posedge i_clk) begin
    tag_r[0] <= iss_tag;
    for (int stage = 1; stage < STAGES; stage++) begin
      tag_r[stage] <= tag_r[stage-1];
    end
    tree_r_tag_r[0] <= tag_r[SUM_STAGE];
    tree_n_tag_r[0] <= tag_r[NORM_STAGE];
    for (int level = 1; level < TREE_LEVELS; level++) begin
      tree_r_tag_r[level] <= tree_r_tag_r[level-1];
      tree_n_tag_r[level] <= tree_n_tag_r[level-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r    <= '0;
      tree_r_valid_r <= '0;
      tree_n_valid_r <= '0;
    end else begin
      tag_valid_r    <= {tag_valid_r[STAGES-2:0], i_iss_valid};
      tree_r_valid_r <= {tree_r_valid_r[TREE_LEVELS-2:0], tag_valid_r[SUM_STAGE]};
      tree_n_valid_r <= {tree_n_valid_r[TREE_LEVELS-2:0], tag_valid_r[NORM_STAGE]};
    end
  end

  // Rounded products
  assign o_q_write = tag_valid_r[PROD_STAGE] && tag_r[PROD_STAGE].op == QR_OP_Q;
  assign o_s_write = tag_valid_r[PROD_STAGE] && tag_r[PROD_STAGE].op == QR_OP_S;
  assign o_prod_chunk = tag_r[PROD_STAGE].chunk;
  assign o_prod_last = tag_r[PROD_STAGE].last;
  assign o_prod_step = tag_r[PROD_STAGE].step;

  // Working matrix update
  assign o_u_write = tag_valid_r[SUM_STAGE] && tag_r[SUM_STAGE].op == QR_OP_U;
  assign o_sum_chunk = tag_r[SUM_STAGE].chunk;
  assign o_sum_group = tag_r[SUM_STAGE].group;
  assign o_sum_col_valid = tag_r[SUM_STAGE].col_valid;

  // Reductions
  assign o_r_step = tree_r_valid_r[TREE_LEVELS-1] && tree_r_tag_r[TREE_LEVELS-1].op == QR_OP_R;
  assign o_r_done = o_r_step && tree_r_tag_r[TREE_LEVELS-1].last;
  assign o_r_first = tree_r_tag_r[TREE_LEVELS-1].first;
  assign o_r_group = tree_r_tag_r[TREE_LEVELS-1].group;
  assign o_r_row = tree_r_tag_r[TREE_LEVELS-1].step;
  assign o_r_col_valid = tree_r_tag_r[TREE_LEVELS-1].col_valid;
  assign o_n_step = tree_n_valid_r[TREE_LEVELS-1] && tree_n_tag_r[TREE_LEVELS-1].op == QR_OP_N;
  assign o_n_done = o_n_step && tree_n_tag_r[TREE_LEVELS-1].last;
  assign o_n_first = tree_n_tag_r[TREE_LEVELS-1].first;
  assign o_n_col_valid = tree_n_tag_r[TREE_LEVELS-1].col_valid;

  for (genvar s = 0; s < LANE_COLS; s++) begin : g_col
    assign o_sum_col[s] = tag_r[SUM_STAGE].col[s];
    assign o_r_col[s]   = tree_r_tag_r[TREE_LEVELS-1].col[s];
    assign o_n_col[s]   = tree_n_tag_r[TREE_LEVELS-1].col[s];
  end

endmodule
