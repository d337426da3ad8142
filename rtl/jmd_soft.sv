// Max-log LLRs from the final sorted list.
//
// Survivors arrive K_PER_CYCLE per beat. For each survivor we scale its
// metric distance to the decision into an LLR magnitude, one multiplier pair
// per lane, while a priority encoder per real level and Gray bit keeps the
// rank of the first survivor whose bit differs from the decision's. Once the
// whole list is in, the bits are mapped to user order and each picks the
// magnitude of its counter-hypothesis, or the clamp when there is none.
module jmd_soft
  import jmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                       i_valid,
    input vec_tag_t                   i_tag,
    input surv_t    [K_PER_CYCLE-1:0] i_surv,

    output logic                  o_soft_rd,
    output logic      [CTX_W-1:0] o_soft_rd_ctx,
    output logic                  o_soft_rd_bank,
    output logic                  o_soft_rd_last,
    input  soft_par_t             i_soft_rd_data,

    output logic      o_valid,
    output soft_vec_t o_vec
);

  localparam int LATENCY = 9;
  localparam int LANES = K_PER_CYCLE;
  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int DIM_BITS = BITS_MAX / 2;
  localparam int SPLIT = (METRIC_W + 1) / 2;
  localparam int PART_W = SPLIT + SCALE_M_W;
  localparam int PROD_W = METRIC_W + SCALE_M_W;
  localparam int MAG_W = LLR_W - 1;
  localparam int STREAM_W = $clog2(NT_MAX);

  typedef logic [DIM_BITS-1:0] gray_t;
  typedef logic [MAG_W-1:0] mag_t;

  if (LANES * FRAME != K_MAX || (1 << LANE_W) != LANES || K_MAX < 8) begin : g_bad_build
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

  // min(RND(x, s), 127) without a wide rounding add: with t = x >> (s - 1),
  // RND(x, s) is (t + 1) >> 1, and t can be clipped to 255 first.
  function automatic mag_t round_mag(logic [PROD_W-1:0] x, logic [SCALE_S_W-1:0] s);
    logic [PROD_W-1:0] shifted;
    logic [7:0] clipped;
    logic [7:0] halved;
    if (s == '0) begin
      return (|x[PROD_W-1:MAG_W]) ? mag_t'(LLR_MAX) : x[MAG_W-1:0];
    end
    shifted = x >> (s - 1'b1);
    clipped = (|shifted[PROD_W-1:8]) ? 8'hff : shifted[7:0];
    halved  = {1'b0, clipped[7:1]} + 8'(clipped[0]);
    return halved[7] ? mag_t'(LLR_MAX) : halved[6:0];
  endfunction

  logic      [      LATENCY:1]                             phase_r;
  logic                                                    beat_any;
  logic                                                    soft_rd_r;
  logic                                                    soft_rd_bank_r;
  logic                                                    soft_rd_last_r;
  logic      [      CTX_W-1:0]                             soft_rd_ctx_r;
  vec_tag_t                                                tag_r;
  vec_tag_t                                                map_tag_r;
  vec_tag_t                                                out_tag_r;
  soft_par_t                                               par_r;
  mod_e                                                    beat_mod;
  logic      [   METRIC_W-1:0]                             best_metric;
  logic      [   METRIC_W-1:0]                             best_metric_r;
  gray_t     [ NUM_LEVELS-1:0]                             decision;
  gray_t     [ NUM_LEVELS-1:0]                             decision_r;

  // Magnitude lanes
  logic      [   METRIC_W-1:0]                             dist_r         [LANES];
  logic      [   METRIC_W-1:0]                             dist_wait_r    [LANES];
  logic      [  SCALE_M_W-1:0]                             scale_m;
  logic      [     PART_W-1:0]                             part_lo_r      [LANES];
  logic      [     PART_W-1:0]                             part_hi_r      [LANES];
  logic      [     PROD_W-1:0]                             prod_r         [LANES];
  logic      [  SCALE_S_W-1:0]                             scale_s_r;
  mag_t      [      K_MAX-1:0]                             mag_r;

  // Counter-hypothesis search
  gray_t     [      LANES-1:0][NUM_LEVELS-1:0]             lane_gray;
  logic      [ NUM_LEVELS-1:0][  DIM_BITS-1:0]             found_r;
  logic      [ NUM_LEVELS-1:0][  DIM_BITS-1:0]             found_nxt;
  logic      [ NUM_LEVELS-1:0][  DIM_BITS-1:0][KIDX_W-1:0] rank_r;
  logic      [ NUM_LEVELS-1:0][  DIM_BITS-1:0][KIDX_W-1:0] rank_nxt;

  // Mapping to user order
  logic      [     NT_MAX-1:0][  STREAM_W-1:0]             stream_of_r;
  logic      [     NT_MAX-1:0]                             user_hit_r;
  logic      [LLR_PER_VEC-1:0]                             map_used;
  logic      [LLR_PER_VEC-1:0]                             map_found;
  logic      [LLR_PER_VEC-1:0]                             map_negative;
  logic      [LLR_PER_VEC-1:0][    KIDX_W-1:0]             map_rank;
  logic      [LLR_PER_VEC-1:0]                             map_used_r;
  logic      [LLR_PER_VEC-1:0]                             map_found_r;
  logic      [LLR_PER_VEC-1:0]                             map_negative_r;
  logic      [LLR_PER_VEC-1:0][    KIDX_W-1:0]             map_rank_r;
  logic      [    CLAMP_W-1:0]                             clamp_r;
  mag_t      [LLR_PER_VEC-1:0]                             magnitude;
  logic      [LLR_PER_VEC-1:0][     LLR_W-1:0]             llr;
  logic      [LLR_PER_VEC-1:0][     LLR_W-1:0]             llr_r;

  // Frame phases, bit p high p cycles after i_valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= {phase_r[LATENCY-1:1], i_valid};
    end
  end

  assign beat_any = i_valid || |phase_r[3:1];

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

  // Decision and frame state
  always_comb begin
    for (int l = 0; l < NUM_LEVELS; l++) begin
      decision[l] = i_valid ? gray_of(i_surv[0].sym[l][SYM_W-1:1], i_tag.mod) : decision_r[l];
    end
    best_metric = i_valid ? i_surv[0].metric : best_metric_r;
    beat_mod = i_valid ? i_tag.mod : tag_r.mod;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      tag_r <= i_tag;
      decision_r <= decision;
      best_metric_r <= best_metric;
    end
    if (phase_r[2]) begin
      par_r <= i_soft_rd_data;
    end
    if (phase_r[4]) begin
      map_tag_r <= tag_r;
    end
    if (phase_r[8]) begin
      out_tag_r <= map_tag_r;
    end
  end

  // Magnitude lanes
  // Beat b's survivors are at the lane input in cycle b and their
  // magnitudes land in mag_r at the end of cycle b + 4. Each distance waits a
  // cycle, because the scale only comes back from the store in cycle 2. The
  // list is sorted, so the distance to the decision is never negative.
  assign scale_m = phase_r[2] ? i_soft_rd_data.scale_m : par_r.scale_m;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (beat_any) begin
        dist_r[lane] <= i_surv[lane].metric - best_metric;
      end
      if (|phase_r[4:1]) begin
        dist_wait_r[lane] <= dist_r[lane];
      end
      if (|phase_r[5:2]) begin
        part_lo_r[lane] <= PART_W'(dist_wait_r[lane][SPLIT-1:0]) * PART_W'(scale_m);
        part_hi_r[lane] <= PART_W'(dist_wait_r[lane][METRIC_W-1:SPLIT]) * PART_W'(scale_m);
      end
      if (|phase_r[6:3]) begin
        prod_r[lane] <= PROD_W'(part_lo_r[lane]) + (PROD_W'(part_hi_r[lane]) << SPLIT);
      end
      for (int b = 0; b < FRAME; b++) begin
        if (phase_r[b+4]) begin
          mag_r[b*LANES+lane] <= round_mag(prod_r[lane], scale_s_r);
        end
      end
    end
    if (|phase_r[6:3]) begin
      scale_s_r <= par_r.scale_s;
    end
  end

  // Counter-hypothesis search
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int l = 0; l < NUM_LEVELS; l++) begin
        lane_gray[lane][l] = gray_of(i_surv[lane].sym[l][SYM_W-1:1], beat_mod);
      end
    end
  end

  always_comb begin
    found_nxt = found_r;
    rank_nxt  = rank_r;
    for (int l = 0; l < NUM_LEVELS; l++) begin
      for (int g = 0; g < DIM_BITS; g++) begin
        logic hit;
        logic [LANE_W-1:0] lane_hit;
        hit = 1'b0;
        lane_hit = '0;
        for (int lane = LANES - 1; lane >= 0; lane--) begin
          if (i_surv[lane].valid && lane_gray[lane][l][g] != decision[l][g]) begin
            hit = 1'b1;
            lane_hit = LANE_W'(lane);
          end
        end
        if (i_valid) begin
          found_nxt[l][g] = hit;
          rank_nxt[l][g]  = {2'd0, lane_hit};
        end else if (!found_r[l][g] && hit) begin
          found_nxt[l][g] = 1'b1;
          rank_nxt[l][g]  = {phase_r[3] || phase_r[2], phase_r[3] || phase_r[1], lane_hit};
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_any) begin
      found_r <= found_nxt;
      rank_r  <= rank_nxt;
    end
  end

  // User order
  // The last sorted stream naming a user wins, as a repeated entry would in
  // a plain scatter. A user named by no stream gets zero LLRs.
  always_ff @(posedge i_clk) begin
    if (phase_r[3]) begin
      for (int user = 0; user < NT_MAX; user++) begin
        user_hit_r[user]  <= 1'b0;
        stream_of_r[user] <= '0;
        for (int k = 0; k < NT_MAX; k++) begin
          if (k < 32'(tag_r.nt) && par_r.perm[k] == NT_W'(user)) begin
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
        assign mode_used[m] = USER < 32'(tag_r.nt) && user_hit_r[USER];
        assign mode_found[m] = found_r[level][GBIT];
        assign mode_rank[m] = rank_r[level][GBIT];
        assign mode_negative[m] = decision_r[level][GBIT];
      end else begin : g_none
        assign mode_used[m] = 1'b0;
        assign mode_found[m] = 1'b0;
        assign mode_rank[m] = '0;
        assign mode_negative[m] = 1'b0;
      end
    end

    always_comb begin
      case (tag_r.mod)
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

  always_ff @(posedge i_clk) begin
    if (phase_r[4]) begin
      map_used_r <= map_used;
      map_found_r <= map_found;
      map_rank_r <= map_rank;
      map_negative_r <= map_negative;
      clamp_r <= par_r.clamp;
    end
  end

  // Sign, clamp and output
  always_comb begin
    for (int n = 0; n < LLR_PER_VEC; n++) begin
      magnitude[n] = map_found_r[n] ? mag_r[map_rank_r[n]] : mag_t'(clamp_r);
      if (!map_used_r[n]) begin
        llr[n] = '0;
      end else if (map_negative_r[n]) begin
        llr[n] = -LLR_W'(magnitude[n]);
      end else begin
        llr[n] = LLR_W'(magnitude[n]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_r[8]) begin
      llr_r <= llr;
    end
  end

  assign o_valid   = phase_r[LATENCY];
  assign o_vec.tag = out_tag_r;
  assign o_vec.llr = llr_r;

`ifndef SYNTHESIS
  a_frame_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> phase_r[3:1] == '0);
  a_decision_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_surv[0].valid);
  for (genvar lane = 0; lane < LANES; lane++) begin : g_sorted
    a_sorted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        beat_any && i_surv[lane].valid |-> i_surv[lane].metric >= best_metric);
  end
`endif

endmodule
