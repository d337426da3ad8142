// Back half of a level stage. We merge the sorted child lists of the frame's
// parents into the K_MAX best under the key (invalid, metric, parent rank,
// child rank). A tree of bitonic merges reduces each cycle's K_PER_CYCLE
// lists to one partial list, two more merge levels combine the frame's four
// partial lists, and the survivors are rebuilt by gathering each parent's
// symbol path by rank. Ranks at or above the frame's K leave invalid.
module jmd_bmrg
  import jmd_pkg::*;
#(
    parameter  int STAGE       = 0,
    localparam int PATH_LEVELS = (STAGE > 0) ? STAGE : 1,
    localparam int Z_ROWS      = (STAGE < NUM_LEVELS - 1) ? NUM_LEVELS - 1 - STAGE : 1,
    localparam int CHILDREN    = (K_MAX < 1 << (BITS_MAX / 2)) ? K_MAX : 1 << (BITS_MAX / 2)
) (
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    // frame head and parent paths, HEAD_LEAD cycles ahead of the children
    input  logic                                                      i_head_valid,
    input  vec_tag_t                                                  i_head_tag,
    input  logic     [     Z_ROWS-1:0][        Z_W-1:0]               i_head_z,
    input  logic     [K_PER_CYCLE-1:0][PATH_LEVELS-1:0][   SYM_W-1:0] i_path,
    // children, each parent's valid ones first with non-decreasing metrics
    input  logic                                                      i_valid,
    input  logic     [K_PER_CYCLE-1:0][   CHILDREN-1:0]               i_child_valid,
    input  logic     [K_PER_CYCLE-1:0][   CHILDREN-1:0][METRIC_W-1:0] i_child_metric,
    input  logic     [K_PER_CYCLE-1:0][   CHILDREN-1:0][   SYM_W-1:0] i_child_sym,
    output logic                                                      o_valid,
    output vec_tag_t                                                  o_tag,
    output logic     [ NUM_LEVELS-1:0][        Z_W-1:0]               o_z,
    output surv_t    [K_PER_CYCLE-1:0]                                o_surv
);

  localparam int ROW = NUM_LEVELS - 1 - STAGE;
  localparam int HEAD_LEAD = 4;
  localparam int LAYERS_PER_REG = 3;
  localparam int LANE_W = $clog2(K_PER_CYCLE);
  localparam int PRANK_W = KIDX_W;
  localparam int CRANK_W = $clog2(CHILDREN);
  localparam int KEY_W = 1 + METRIC_W + PRANK_W + CRANK_W;
  localparam int REC_W = KEY_W + SYM_W;
  localparam int TREE_LEVELS = $clog2(K_PER_CYCLE);

  // Record fields, most significant first
  localparam int SYM_LSB = 0;
  localparam int CRANK_LSB = SYM_LSB + SYM_W;
  localparam int PRANK_LSB = CRANK_LSB + CRANK_W;
  localparam int METRIC_LSB = PRANK_LSB + PRANK_W;
  localparam int INVALID_BIT = METRIC_LSB + METRIC_W;

  // Length of the lists entering level `level` of the per-cycle tree
  function automatic int list_len(input int level);
    list_len = ((CHILDREN << level) < K_MAX) ? CHILDREN << level : K_MAX;
  endfunction

  // Compare-exchange layers ahead of level `level` of the per-cycle tree
  function automatic int tree_layers(input int level);
    tree_layers = 0;
    for (int x = 0; x < level; x++) begin
      tree_layers += 1 + $clog2(list_len(x));
    end
  endfunction

  // Schedule in cycles after i_valid. The per-cycle tree takes TREE_CYCLES,
  // the pair merge PAIR_CYCLES and the final merge FINAL_CYCLES, whose last
  // register is final_r. Beat 3's partial list is the last to arrive.
  localparam int MERGE_LAYERS = 1 + $clog2(K_MAX);
  localparam int TREE_CYCLES = (tree_layers(TREE_LEVELS) + LAYERS_PER_REG - 1) / LAYERS_PER_REG;
  localparam int PAIR_CYCLES = (MERGE_LAYERS + LAYERS_PER_REG - 1) / LAYERS_PER_REG;
  localparam int FINAL_CYCLES = MERGE_LAYERS / LAYERS_PER_REG + 1;
  localparam int HOLD_AT = TREE_CYCLES;
  localparam int HOLD_PAIR_AT = TREE_CYCLES + 1 + PAIR_CYCLES;
  localparam int FINAL_AT = TREE_CYCLES + FRAME - 1 + PAIR_CYCLES + FINAL_CYCLES;
  localparam int DELAYS = FINAL_AT + FRAME;

  // A slot lives from its head to the gather of output beat 3
  localparam int SLOTS = (HEAD_LEAD + FINAL_AT + FRAME - 1) / FRAME + 1;
  localparam int SLOT_W = $clog2(SLOTS);

  // z leaves with o_valid, Z_OUT cycles after the head. jmd_lvl holds it
  // from the head to head + 3, and z_hold_r[j] from 4(j + 1) to 4(j + 1) + 3,
  // because each register takes it in the last cycle its predecessor holds
  // it. A ring slot would hold it longer than needed and add a read mux.
  localparam int Z_OUT = HEAD_LEAD + FINAL_AT + 1;
  localparam int Z_HOLDS = Z_OUT / FRAME;

  if (list_len(TREE_LEVELS) != K_MAX || K_PER_CYCLE < 2) begin : g_bad_size
    $error("jmd_bmrg needs at least two lanes whose children fill K_MAX");
  end

  if (HEAD_LEAD != FRAME || Z_HOLDS < 2) begin : g_bad_lead
    $error("jmd_bmrg expects the head one frame ahead of the children");
  end

  logic     [     DELAYS-1:0]                                              delay;
  logic     [     DELAYS-1:1]                                              delay_r;
  logic     [      FRAME-2:0]                                              head_beats_r;
  logic                                                                    path_write;
  logic     [     LANE_W+1:0]                                              path_at;
  logic     [            1:0]                                              in_beat;
  logic     [            1:0]                                              out_beat;
  logic     [     SLOT_W-1:0]                                              wr_slot_r;
  logic     [     SLOT_W-1:0]                                              rd_slot_r;

  vec_tag_t [      SLOTS-1:0]                                              ring_tag_r;
  logic     [    Z_HOLDS-1:0]                                              z_load;
  logic     [    Z_HOLDS-1:0][     Z_ROWS-1:0][        Z_W-1:0]            z_hold_r;
  logic     [      SLOTS-1:0][      K_MAX-1:0][PATH_LEVELS-1:0][SYM_W-1:0] ring_path_r;

  logic     [      K_MAX-1:0][PATH_LEVELS-1:0][      SYM_W-1:0]            slot_path;
  logic     [K_PER_CYCLE-1:0][   CHILDREN-1:0][      REC_W-1:0]            lane_rec;
  logic     [      K_MAX-1:0][      REC_W-1:0]                             partial;
  logic     [      K_MAX-1:0][      REC_W-1:0]                             hold_r;
  logic     [      K_MAX-1:0][      REC_W-1:0]                             pair_list;
  logic     [      K_MAX-1:0][      REC_W-1:0]                             hold_pair_r;
  logic     [      K_MAX-1:0][      REC_W-1:0]                             final_nxt;
  logic     [      K_MAX-1:0][      REC_W-1:0]                             final_r;

  surv_t    [K_PER_CYCLE-1:0]                                              surv_nxt;
  surv_t    [K_PER_CYCLE-1:0]                                              surv_r;
  logic                                                                    valid_r;
  vec_tag_t                                                                tag_r;

  // Frame timing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_r      <= '0;
      head_beats_r <= '0;
    end else begin
      delay_r      <= delay[DELAYS-2:0];
      head_beats_r <= {head_beats_r[FRAME-3:0], i_head_valid};
    end
  end

  assign delay = {delay_r, i_valid};
  assign in_beat = {delay[2] || delay[3], delay[1] || delay[3]};
  assign out_beat = {
    delay[FINAL_AT+2] || delay[FINAL_AT+3], delay[FINAL_AT+1] || delay[FINAL_AT+3]
  };

  // Frame ring: tag and parent paths
  assign path_write = i_head_valid || head_beats_r != '0;
  assign path_at = {
    head_beats_r[1] || head_beats_r[2], head_beats_r[0] || head_beats_r[2], LANE_W'(0)
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_slot_r <= '0;
      rd_slot_r <= '0;
    end else begin
      if (head_beats_r[FRAME-2]) begin
        wr_slot_r <= (wr_slot_r == SLOT_W'(SLOTS - 1)) ? '0 : wr_slot_r + 1'b1;
      end
      if (delay[FINAL_AT+FRAME-1]) begin
        rd_slot_r <= (rd_slot_r == SLOT_W'(SLOTS - 1)) ? '0 : rd_slot_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_head_valid) begin
      ring_tag_r[wr_slot_r] <= i_head_tag;
    end
    if (path_write) begin
      for (int lane = 0; lane < K_PER_CYCLE; lane++) begin
        ring_path_r[wr_slot_r][path_at+(LANE_W+2)'(lane)] <= i_path[lane];
      end
    end
  end

  // z chain
  always_comb begin
    z_load = '0;
    z_load[0] = head_beats_r[FRAME-2];
    for (int j = 1; j < Z_HOLDS; j++) begin
      z_load[j] = delay[FRAME*(j+1)-1-HEAD_LEAD];
    end
  end

  always_ff @(posedge i_clk) begin
    if (z_load[0]) begin
      z_hold_r[0] <= i_head_z;
    end
    for (int j = 1; j < Z_HOLDS; j++) begin
      if (z_load[j]) begin
        z_hold_r[j] <= z_hold_r[j-1];
      end
    end
  end

  // Records; an invalid child sorts after every valid one
  always_comb begin
    for (int lane = 0; lane < K_PER_CYCLE; lane++) begin
      for (int c = 0; c < CHILDREN; c++) begin
        lane_rec[lane][c] = {
          !i_child_valid[lane][c],
          i_child_valid[lane][c] ? i_child_metric[lane][c] : METRIC_SAT,
          in_beat,
          LANE_W'(lane),
          CRANK_W'(c),
          i_child_sym[lane][c]
        };
      end
    end
  end

  // Per-cycle merge tree
  for (genvar level = 0; level < TREE_LEVELS; level++) begin : g_tree
    localparam int LISTS = K_PER_CYCLE >> (level + 1);
    localparam int N = list_len(level);
    localparam int KEEP = list_len(level + 1);

    logic [LISTS-1:0][KEEP-1:0][REC_W-1:0] lists;

    for (genvar m = 0; m < LISTS; m++) begin : g_merge
      logic [N-1:0][REC_W-1:0] list_a;
      logic [N-1:0][REC_W-1:0] list_b;

      if (level == 0) begin : g_leaf
        assign list_a = lane_rec[2*m];
        assign list_b = lane_rec[2*m+1];
      end else begin : g_inner
        assign list_a = g_tree[level-1].lists[2*m];
        assign list_b = g_tree[level-1].lists[2*m+1];
      end

      jmd_bitonic_merge #(
          .N             (N),
          .KEEP          (KEEP),
          .WIDTH         (REC_W),
          .KEY_W         (KEY_W),
          .LAYER_BASE    (tree_layers(level)),
          .LAYERS_PER_REG(LAYERS_PER_REG),
          .REG_LAST      (level == TREE_LEVELS - 1)
      ) u_merge (
          .i_clk (i_clk),
          .i_a   (list_a),
          .i_b   (list_b),
          .o_list(lists[m])
      );
    end
  end

  assign partial = g_tree[TREE_LEVELS-1].lists[0];

  // Beats 0 and 2 wait for beats 1 and 3
  always_ff @(posedge i_clk) begin
    if (delay[HOLD_AT] || delay[HOLD_AT+2]) begin
      hold_r <= partial;
    end
  end

  jmd_bitonic_merge #(
      .N             (K_MAX),
      .KEEP          (K_MAX),
      .WIDTH         (REC_W),
      .KEY_W         (KEY_W),
      .LAYER_BASE    (0),
      .LAYERS_PER_REG(LAYERS_PER_REG),
      .REG_LAST      (1'b1)
  ) u_pair (
      .i_clk (i_clk),
      .i_a   (hold_r),
      .i_b   (partial),
      .o_list(pair_list)
  );

  // Beats 0 and 1 wait for beats 2 and 3
  always_ff @(posedge i_clk) begin
    if (delay[HOLD_PAIR_AT]) begin
      hold_pair_r <= pair_list;
    end
  end

  jmd_bitonic_merge #(
      .N             (K_MAX),
      .KEEP          (K_MAX),
      .WIDTH         (REC_W),
      .KEY_W         (KEY_W),
      .LAYER_BASE    (0),
      .LAYERS_PER_REG(LAYERS_PER_REG),
      .REG_LAST      (1'b0)
  ) u_final (
      .i_clk (i_clk),
      .i_a   (hold_pair_r),
      .i_b   (pair_list),
      .o_list(final_nxt)
  );

  always_ff @(posedge i_clk) begin
    if (delay[FINAL_AT-1]) begin
      final_r <= final_nxt;
    end
  end

  // Gather one beat of survivors
  assign slot_path = ring_path_r[rd_slot_r];

  always_comb begin
    int unsigned k;
    k = k_value(ring_tag_r[rd_slot_r].k);
    for (int q = 0; q < K_PER_CYCLE; q++) begin
      logic [ LANE_W+1:0] rank;
      logic [  REC_W-1:0] rec;
      logic [PRANK_W-1:0] parent;
      rank = {out_beat, LANE_W'(q)};
      rec = final_r[rank];
      parent = rec[PRANK_LSB+:PRANK_W];
      surv_nxt[q].valid = !rec[INVALID_BIT] && int'(rank) < int'(k);
      surv_nxt[q].metric = rec[METRIC_LSB+:METRIC_W];
      for (int l = 0; l < NUM_LEVELS; l++) begin
        if (l > ROW) begin
          surv_nxt[q].sym[l] = slot_path[parent][(l-ROW-1)%PATH_LEVELS];
        end else if (l == ROW) begin
          surv_nxt[q].sym[l] = rec[SYM_LSB+:SYM_W];
        end else begin
          surv_nxt[q].sym[l] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    surv_r <= surv_nxt;
    if (delay[FINAL_AT]) begin
      tag_r <= ring_tag_r[rd_slot_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= delay[FINAL_AT];
    end
  end

  assign o_valid = valid_r;
  assign o_tag   = tag_r;
  always_comb begin
    o_z = '0;
    for (int l = 0; l < ROW; l++) begin
      o_z[l] = z_hold_r[Z_HOLDS-1][l];
    end
  end
  assign o_surv = surv_r;

  // The child rank only orders ties, a stage without levels above has no
  // path and the last stage passes no z
  logic unused_bits;
  always_comb begin
    unused_bits = 1'b0;
    for (int i = 0; i < K_MAX; i++) begin
      unused_bits ^= ^final_r[i][CRANK_LSB+:CRANK_W];
    end
    if (STAGE == 0) begin
      unused_bits ^= ^slot_path;
    end
    if (ROW == 0) begin
      unused_bits ^= ^z_hold_r;
    end
  end

`ifndef SYNTHESIS
  logic                  children_ok;
  logic                  final_sorted;
  logic                  valid_first;
  logic        [    2:0] out_beats_r;
  logic        [SLOTS:0] frames_r;
  int unsigned           final_k;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_beats_r <= '0;
      frames_r    <= '0;
    end else begin
      out_beats_r <= {out_beats_r[1:0], valid_r};
      frames_r    <= frames_r + (SLOTS + 1)'(i_head_valid) - (SLOTS + 1)'(delay[FINAL_AT+FRAME-1]);
    end
  end

  always_comb begin
    children_ok = 1'b1;
    for (int lane = 0; lane < K_PER_CYCLE; lane++) begin
      for (int c = 1; c < CHILDREN; c++) begin
        if (i_child_valid[lane][c] && (!i_child_valid[lane][c-1] ||
            i_child_metric[lane][c] < i_child_metric[lane][c-1])) begin
          children_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    final_k = k_value(ring_tag_r[rd_slot_r].k);
    final_sorted = 1'b1;
    valid_first = 1'b1;
    for (int i = 1; i < K_MAX; i++) begin
      if (final_r[i][REC_W-1-:KEY_W] <= final_r[i-1][REC_W-1-:KEY_W]) begin
        final_sorted = 1'b0;
      end
      if (!final_r[i][INVALID_BIT] && i < int'(final_k) &&
          (final_r[i-1][INVALID_BIT] || i - 1 >= int'(final_k))) begin
        valid_first = 1'b0;
      end
    end
  end

  a_head_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_valid |-> ##HEAD_LEAD i_valid);
  a_head_z_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_beats_r != '0 |-> $stable(
      i_head_z
  ));
  a_child_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $past(
      i_head_valid, HEAD_LEAD
  ));
  a_frame_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> !(delay[1] || delay[2] || delay[3]));
  a_children_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid || delay[1] || delay[2] || delay[3]) |-> children_ok);
  a_final_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) delay[FINAL_AT] |-> final_sorted);
  a_valid_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) delay[FINAL_AT] |-> valid_first);
  a_out_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> out_beats_r == '0);
  a_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frames_r <= (SLOTS + 1)'(SLOTS));
`endif

endmodule
