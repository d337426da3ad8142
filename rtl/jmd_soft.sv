// Max-log extrinsic LLRs from the final sorted list and the a priori LLRs.
//
// Survivors arrive K_PER_CYCLE per beat. Each lane scales the metric distance
// of its survivor to list entry 0, saturates it and adds the a priori penalty
// of the survivor's bits, which jmd_soft_prior looks up a cycle earlier. Once
// the whole list has its a posteriori metric, jmd_soft_sort re-sorts it and
// finds each bit's counter-hypothesis, and the last cycle maps the bits to
// user order and subtracts the a priori LLR from the metric difference.
module jmd_soft
  import jmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                       i_valid,
    input vec_tag_t                   i_tag,
    input surv_t    [K_PER_CYCLE-1:0] i_surv,

    input logic                              i_apr_valid,
    input logic [LLR_PER_VEC-1:0][LLR_W-1:0] i_apr_llr,

    output logic                  o_soft_rd,
    output logic      [CTX_W-1:0] o_soft_rd_ctx,
    output logic                  o_soft_rd_bank,
    output logic                  o_soft_rd_last,
    input  soft_par_t             i_soft_rd_data,

    output logic      o_valid,
    output soft_vec_t o_vec
);

  localparam int LATENCY = 10;
  localparam int LANES = K_PER_CYCLE;
  localparam int DIM_BITS = BITS_MAX / 2;
  localparam int SPLIT = (METRIC_W + 1) / 2;
  localparam int PART_W = SPLIT + SCALE_M_W;
  localparam int PROD_W = METRIC_W + SCALE_M_W;
  localparam int ROUND_W = APR_D_W + 1;
  localparam int DIFF_W = APR_M_W + 2;
  localparam int STREAM_W = $clog2(NT_MAX);

  typedef logic [DIM_BITS-1:0] gray_t;
  typedef logic [NUM_LEVELS-1:0][DIM_BITS-1:0] entry_gray_t;
  typedef logic [APR_M_W-1:0] post_t;

  if (LANES * FRAME != K_MAX || (LANES & (LANES - 1)) != 0 || K_MAX < 8) begin : g_bad_build
    $error("jmd_soft expects K_MAX a power of two, at least 8");
  end

  // Gray code of the PAM index (s + P - 1) / 2, which is (s >>> 1) + P / 2
  // for an odd symbol s
  function automatic gray_t gray_of(logic [SYM_W-1:1] sym_half, mod_e mod);
    gray_t index;
    case (mod)
      MOD_QPSK:  index = gray_t'(sym_half) + gray_t'(1);
      MOD_QAM16: index = gray_t'(sym_half) + gray_t'(2);
      default:   index = gray_t'(sym_half) + gray_t'(4);
    endcase
    return index ^ (index >> 1);
  endfunction

  // min(RND(x, s), APR_D_MAX) + penalty. With t = 2x >> s, RND(x, s) is
  // (t + 1) >> 1 for every s, so the rounding bit goes in as a carry. A t of
  // 2 APR_D_MAX or more is saturated, and the saturated sum is taken beside
  // the plain one so that the adder starts straight after the shift.
  function automatic post_t post_metric(logic [PROD_W-1:0] x, logic [SCALE_S_W-1:0] s,
                                        logic [APR_P_W-1:0] penalty);
    logic [PROD_W:0] shifted;
    logic over;
    shifted = {x, 1'b0} >> s;
    over = |shifted[PROD_W:ROUND_W] || &shifted[ROUND_W-1:1];
    if (over) begin
      return post_t'(APR_D_MAX) + post_t'(penalty);
    end
    return post_t'(shifted[ROUND_W-1:1]) + post_t'(penalty) + post_t'(shifted[0]);
  endfunction

  logic        [      LATENCY:1]                           phase_r;
  logic        [      LATENCY:0]                           phase;
  logic                                                    beat_any;
  logic                                                    soft_rd_r;
  logic                                                    soft_rd_bank_r;
  logic                                                    soft_rd_last_r;
  logic        [      CTX_W-1:0]                           soft_rd_ctx_r;
  vec_tag_t                                                tag_r;
  vec_tag_t                                                map_tag_r;
  vec_tag_t                                                out_tag_r;
  soft_par_t                                               par_r;
  mod_e                                                    beat_mod;
  logic        [   METRIC_W-1:0]                           best_metric;
  logic        [   METRIC_W-1:0]                           best_metric_r;

  // A priori LLRs, -128 read as -127
  logic        [LLR_PER_VEC-1:0][   LLR_W-1:0]             apr_in;
  logic        [LLR_PER_VEC-1:0][   LLR_W-1:0]             apr_r;
  logic        [LLR_PER_VEC-1:0][   LLR_W-1:0]             apr_mid_r;
  logic        [LLR_PER_VEC-1:0][   LLR_W-1:0]             apr_out_r;

  // Entries of the list
  entry_gray_t [      LANES-1:0]                           lane_gray;
  entry_gray_t [      K_MAX-1:0]                           gray_r;
  entry_gray_t [      K_MAX-1:0]                           gray_sort_r;
  entry_gray_t [      LANES-1:0]                           lookup_gray;
  logic        [      K_MAX-1:0]                           entry_valid_r;
  logic        [      LANES-1:0][ APR_P_W-1:0]             penalty;

  // Metric lanes
  logic        [   METRIC_W-1:0]                           dist_r         [LANES];
  logic        [   METRIC_W-1:0]                           dist_wait_r    [LANES];
  logic        [  SCALE_M_W-1:0]                           scale_m;
  logic        [     PART_W-1:0]                           part_lo_r      [LANES];
  logic        [     PART_W-1:0]                           part_hi_r      [LANES];
  logic        [     PROD_W-1:0]                           prod_r         [LANES];
  logic        [  SCALE_S_W-1:0]                           scale_s_r;
  post_t       [      K_MAX-1:0]                           post_r;
  logic        [      K_MAX-1:0]                           post_valid_r;

  // Re-sorted list
  entry_gray_t                                             decision;
  post_t                                                   best_post;
  logic        [ NUM_LEVELS-1:0][DIM_BITS-1:0]             found;
  logic        [ NUM_LEVELS-1:0][DIM_BITS-1:0][KIDX_W-1:0] rank;
  post_t       [      K_MAX-1:0]                           sorted_post;

  // User order and output
  logic        [     NT_MAX-1:0][STREAM_W-1:0]             stream_of_r;
  logic        [     NT_MAX-1:0]                           user_hit_r;
  logic        [    CLAMP_W-1:0]                           clamp_r;
  logic        [LLR_PER_VEC-1:0]                           map_used;
  logic        [LLR_PER_VEC-1:0]                           map_found;
  logic        [LLR_PER_VEC-1:0]                           map_negative;
  logic        [LLR_PER_VEC-1:0][  KIDX_W-1:0]             map_rank;
  logic        [LLR_PER_VEC-1:0][   LLR_W-1:0]             llr;
  logic        [LLR_PER_VEC-1:0][   LLR_W-1:0]             llr_r;

  // Frame phases, bit p high p cycles after i_valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= {phase_r[LATENCY-1:1], i_valid};
    end
  end

  assign phase = {phase_r, i_valid};
  assign beat_any = |phase[FRAME-1:0];

  // Soft store read, a cycle after i_valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_rd_r <= 1'b0;
    end else begin
      soft_rd_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      soft_rd_ctx_r  <= i_tag.ctx;
      soft_rd_bank_r <= i_tag.bank;
      soft_rd_last_r <= i_tag.blk_last;
    end
  end

  assign o_soft_rd = soft_rd_r;
  assign o_soft_rd_ctx = soft_rd_ctx_r;
  assign o_soft_rd_bank = soft_rd_bank_r;
  assign o_soft_rd_last = soft_rd_last_r;

  // Frame state
  // Every frame field is held until the next frame overwrites it, at least
  // four cycles on, so a field read later than that is copied on.
  always_comb begin
    best_metric = i_valid ? i_surv[0].metric : best_metric_r;
    beat_mod = i_valid ? i_tag.mod : tag_r.mod;
    for (int n = 0; n < LLR_PER_VEC; n++) begin
      if (i_apr_llr[n] == {1'b1, {(LLR_W - 1) {1'b0}}}) begin
        apr_in[n] = -LLR_W'(LLR_MAX);
      end else begin
        apr_in[n] = i_apr_llr[n];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      tag_r <= i_tag;
      best_metric_r <= best_metric;
      apr_r <= apr_in;
    end
    if (phase[2]) begin
      par_r <= i_soft_rd_data;
    end
    if (phase[4]) begin
      map_tag_r   <= tag_r;
      apr_mid_r   <= apr_r;
      gray_sort_r <= gray_r;
    end
    if (phase[8]) begin
      out_tag_r <= map_tag_r;
      apr_out_r <= apr_mid_r;
    end
  end

  // Entries
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int l = 0; l < NUM_LEVELS; l++) begin
        lane_gray[lane][l] = gray_of(i_surv[lane].sym[l][SYM_W-1:1], beat_mod);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < FRAME; b++) begin
      if (phase[b]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          gray_r[b*LANES+lane] <= lane_gray[lane];
          entry_valid_r[b*LANES+lane] <= i_surv[lane].valid;
        end
      end
    end
  end

  // A priori penalties
  // Beat b is looked up in cycle b + 3, once the tables are built from the
  // permutation that the soft store returns in cycle 2.
  always_comb begin
    lookup_gray = '0;
    for (int b = 0; b < FRAME; b++) begin
      if (phase[b+3]) begin
        lookup_gray = gray_r[b*LANES+:LANES];
      end
    end
  end

  jmd_soft_prior u_prior (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_table  (phase[2]),
      .i_mod    (tag_r.mod),
      .i_nt     (tag_r.nt),
      .i_llr    (apr_r),
      .i_perm   (i_soft_rd_data.perm),
      .i_lookup (|phase[FRAME+2:3]),
      .i_gray   (lookup_gray),
      .o_penalty(penalty)
  );

  // Metric lanes
  // Beat b's survivors are at the lane input in cycle b and their a posteriori
  // metrics land in post_r at the end of cycle b + 4. Each distance waits a
  // cycle, because the scale only comes back from the store in cycle 2. The
  // list is sorted, so the distance to entry 0 is never negative.
  assign scale_m = phase[2] ? i_soft_rd_data.scale_m : par_r.scale_m;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (beat_any) begin
        dist_r[lane] <= i_surv[lane].metric - best_metric;
      end
      if (|phase[4:1]) begin
        dist_wait_r[lane] <= dist_r[lane];
      end
      if (|phase[5:2]) begin
        part_lo_r[lane] <= PART_W'(dist_wait_r[lane][SPLIT-1:0]) * PART_W'(scale_m);
        part_hi_r[lane] <= PART_W'(dist_wait_r[lane][METRIC_W-1:SPLIT]) * PART_W'(scale_m);
      end
      if (|phase[6:3]) begin
        prod_r[lane] <= PROD_W'(part_lo_r[lane]) + (PROD_W'(part_hi_r[lane]) << SPLIT);
      end
      for (int b = 0; b < FRAME; b++) begin
        if (phase[b+4]) begin
          post_r[b*LANES+lane] <= post_metric(prod_r[lane], scale_s_r, penalty[lane]);
          post_valid_r[b*LANES+lane] <= entry_valid_r[b*LANES+lane];
        end
      end
    end
    if (|phase[6:3]) begin
      scale_s_r <= par_r.scale_s;
    end
  end

  // Re-sort and counter-hypotheses, in cycle 8
  jmd_soft_sort u_sort (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (phase[8]),
      .i_valid   (post_valid_r),
      .i_post    (post_r),
      .i_gray    (gray_sort_r),
      .o_decision(decision),
      .o_best    (best_post),
      .o_found   (found),
      .o_rank    (rank),
      .o_post    (sorted_post)
  );

  // User order
  // The last sorted stream naming a user wins, as a repeated entry would in
  // a plain scatter. A user named by no stream gets zero LLRs.
  always_ff @(posedge i_clk) begin
    if (phase[6]) begin
      clamp_r <= par_r.clamp;
      for (int user = 0; user < NT_MAX; user++) begin
        user_hit_r[user]  <= 1'b0;
        stream_of_r[user] <= '0;
        for (int k = 0; k < NT_MAX; k++) begin
          if (k < 32'(map_tag_r.nt) && par_r.perm[k] == NT_W'(user)) begin
            user_hit_r[user]  <= 1'b1;
            stream_of_r[user] <= STREAM_W'(k);
          end
        end
      end
    end
  end

  // LLR n of a mode with b bits per dimension is bit n mod b, MSB first, of
  // dimension (n / b) mod 2 of user n / 2b. Each mode gets its own constant
  // positions and the frame's mode picks one.
  for (genvar n = 0; n < LLR_PER_VEC; n++) begin : g_map
    logic [2:0]             mode_used;
    logic [2:0]             mode_found;
    logic [2:0]             mode_negative;
    logic [2:0][KIDX_W-1:0] mode_rank;

    for (genvar m = 0; m < 3; m++) begin : g_mode
      localparam int BITS = m + 1;
      localparam int USER = n / (2 * BITS);
      localparam int DIM = (n / BITS) % 2;
      localparam int GBIT = BITS - 1 - n % BITS;

      if (USER < NT_MAX) begin : g_user
        logic [LVL_W-1:0] level;

        assign level = {stream_of_r[USER], 1'(DIM)};
        assign mode_used[m] = USER < 32'(out_tag_r.nt) && user_hit_r[USER];
        assign mode_found[m] = found[level][GBIT];
        assign mode_rank[m] = rank[level][GBIT];
        assign mode_negative[m] = decision[level][GBIT];
      end else begin : g_none
        assign mode_used[m] = 1'b0;
        assign mode_found[m] = 1'b0;
        assign mode_rank[m] = '0;
        assign mode_negative[m] = 1'b0;
      end
    end

    always_comb begin
      case (out_tag_r.mod)
        MOD_QPSK: begin
          map_used[n] = mode_used[0];
          map_found[n] = mode_found[0];
          map_rank[n] = mode_rank[0];
          map_negative[n] = mode_negative[0];
        end
        MOD_QAM16: begin
          map_used[n] = mode_used[1];
          map_found[n] = mode_found[1];
          map_rank[n] = mode_rank[1];
          map_negative[n] = mode_negative[1];
        end
        default: begin
          map_used[n] = mode_used[2];
          map_found[n] = mode_found[2];
          map_rank[n] = mode_rank[2];
          map_negative[n] = mode_negative[2];
        end
      endcase
    end
  end

  // Extrinsic LLR, clamp and output
  // L_D - L_A is one three-input sum: the counter-hypothesis metric less the
  // decision's, or the other way round for a decision bit of 1.
  always_comb begin
    for (int n = 0; n < LLR_PER_VEC; n++) begin
      logic [APR_M_W-1:0] counter_post;
      logic [APR_M_W-1:0] minuend;
      logic [APR_M_W-1:0] subtrahend;
      logic signed [DIFF_W-1:0] extrinsic;

      counter_post = sorted_post[map_rank[n]];
      minuend = map_negative[n] ? best_post : counter_post;
      subtrahend = map_negative[n] ? counter_post : best_post;
      extrinsic = $signed(DIFF_W'(minuend)) - $signed(DIFF_W'(subtrahend)) -
          DIFF_W'($signed(apr_out_r[n]));

      if (!map_used[n]) begin
        llr[n] = '0;
      end else if (!map_found[n]) begin
        llr[n] = map_negative[n] ? -LLR_W'(clamp_r) : LLR_W'(clamp_r);
      end else if (extrinsic > DIFF_W'(LLR_MAX)) begin
        llr[n] = LLR_W'(LLR_MAX);
      end else if (extrinsic < -DIFF_W'(LLR_MAX)) begin
        llr[n] = -LLR_W'(LLR_MAX);
      end else begin
        llr[n] = extrinsic[LLR_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase[9]) begin
      llr_r <= llr;
    end
  end

  assign o_valid   = phase_r[LATENCY];
  assign o_vec.tag = out_tag_r;
  assign o_vec.llr = llr_r;

`ifndef SYNTHESIS
  // Records of a frame: captured in one phase and last read in a later one,
  // and never captured again by another frame in between
  localparam int RECORDS = 6;
  localparam int CAPTURE[RECORDS] = '{0, 2, 3, 4, 6, 8};
  localparam int LAST_READ[RECORDS] = '{4, 6, 7, 8, 9, 10};

  a_frame_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> phase_r[3:1] == '0);
  a_decision_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_surv[0].valid);
  a_apriori_with_vector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apr_valid == i_valid);
  for (genvar lane = 0; lane < LANES; lane++) begin : g_sorted
    a_sorted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        beat_any && i_surv[lane].valid |-> i_surv[lane].metric >= best_metric);
  end
  for (genvar r = 0; r < RECORDS; r++) begin : g_record
    localparam logic [LATENCY:0] BETWEEN =
        ((LATENCY + 1)'(1) << LAST_READ[r]) - ((LATENCY + 1)'(2) << CAPTURE[r]);
    a_record_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        phase[CAPTURE[r]] |-> (phase & BETWEEN) == '0);
  end
`endif

endmodule
