// Sequencer of the QR engine. Each step picks the pivot from the last norms,
// runs its reciprocal square root and issues q, then the R entries, updates
// and new norms of the other column groups, with priority q > R > U > N > R'
// scaling. A scoreboard of the datapath's write-back pulses lets every
// dependent operation issue in the cycle its input is written, and the issue
// is chosen a cycle ahead from the next state and held in a register.
module jmd_sqrd_ctrl #(
    localparam int NT_MAX    = jmd_pkg::NT_MAX,
    localparam int LANE_COLS = jmd_pkg::QR_CMUL / NT_MAX,
    localparam int COL_W     = $clog2(NT_MAX),
    localparam int GROUPS    = NT_MAX / LANE_COLS,
    localparam int GROUP_W   = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int OP_W      = jmd_pkg::QR_OP_W,
    localparam int CHUNK_W   = jmd_pkg::QR_CHUNK_W,
    localparam int SHIFT_W   = jmd_pkg::QR_SHIFT_W,
    localparam int SH_HALF_W = jmd_pkg::RSQ_SH_W - 1,
    localparam int NORM_W    = jmd_pkg::QR_NORM_W
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // job
    input  logic                        i_start,
    input  logic [   jmd_pkg::NT_W-1:0] i_nt,
    input  logic [             COL_W:0] i_cols_loaded,
    input  logic                        i_sigma_done,
    output logic                        o_done,
    output logic [           COL_W-1:0] o_pos           [   NT_MAX],
    // pivot reciprocal square root
    output logic                        o_rsq_valid,
    output logic [          NORM_W-1:0] o_rsq_x,
    input  logic                        i_rsq_valid,
    input  logic [       SH_HALF_W-1:0] i_rsq_sh_half,
    input  logic [  jmd_pkg::RSQ_W-1:0] i_rsq_y1,
    output logic [           COL_W-1:0] o_step,
    output logic                        o_deficient,
    // issue
    output logic                        o_iss_valid,
    output logic [            OP_W-1:0] o_iss_op,
    output logic [         CHUNK_W-1:0] o_iss_chunk,
    output logic                        o_iss_first,
    output logic                        o_iss_last,
    output logic [         GROUP_W-1:0] o_iss_group,
    output logic [           COL_W-1:0] o_iss_col       [LANE_COLS],
    output logic [       LANE_COLS-1:0] o_iss_col_valid,
    output logic [jmd_pkg::QR_Y1_W-1:0] o_iss_y1,
    output logic [         SHIFT_W-1:0] o_iss_shift,
    // write-back pulses
    input  logic                        i_fb_q_valid,
    input  logic                        i_fb_q_last,
    input  logic                        i_fb_s_valid,
    input  logic                        i_fb_s_last,
    input  logic                        i_fb_u_valid,
    input  logic [         GROUP_W-1:0] i_fb_u_group,
    input  logic [         CHUNK_W-1:0] i_fb_u_chunk,
    input  logic                        i_fb_r_valid,
    input  logic [         GROUP_W-1:0] i_fb_r_group,
    input  logic                        i_fb_n_valid,
    input  logic [          NORM_W-1:0] i_fb_norm       [LANE_COLS],
    input  logic [           COL_W-1:0] i_fb_n_col      [LANE_COLS],
    input  logic [       LANE_COLS-1:0] i_fb_n_col_valid
);

  import jmd_pkg::*;

  localparam int CHUNKS = QR_CHUNKS;
  localparam int N_CHUNKS = 2;
  localparam int Q_CYCLES = (CHUNKS + 2 * LANE_COLS - 1) / (2 * LANE_COLS);
  localparam int S_CYCLES = NT_MAX / (2 * LANE_COLS);
  localparam int LANE_COLS_LOG = $clog2(LANE_COLS);
  localparam int RSQ_LATENCY = 5;
  localparam int TIMER_W = $clog2(RSQ_LATENCY);
  // sh/2 = 4 j + e: y1 takes the scale 2^e and the lanes round at j
  localparam int Y1_SCALE_W = 2;

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_INIT,
    PHASE_STEP
  } phase_e;

  // State
  phase_e phase_r, phase_nxt;
  logic [COL_W-1:0] step_r, step_nxt;
  logic [COL_W:0] nt_r, nt_nxt;
  logic [NT_MAX-1:0] cand_r, cand_nxt;
  logic [COL_W-1:0] pos_r[NT_MAX], pos_nxt[NT_MAX];

  // Group table
  logic [COL_W-1:0] grp_col_r[GROUPS][LANE_COLS], grp_col_nxt[GROUPS][LANE_COLS];
  logic [LANE_COLS-1:0] grp_col_valid_r[GROUPS], grp_col_valid_nxt[GROUPS];
  logic [GROUPS-1:0] grp_exists_r, grp_exists_nxt;

  // Scoreboard
  logic [CHUNK_W-1:0] r_count_r[GROUPS], r_count_nxt[GROUPS];
  logic [GROUPS-1:0] r_done_r, r_done_nxt;
  logic [CHUNK_W-1:0] u_count_r[GROUPS], u_count_nxt[GROUPS];
  logic [CHUNKS-1:0] u_done_r[GROUPS], u_done_nxt[GROUPS];
  logic [CHUNK_W-1:0] n_count_r[GROUPS], n_count_nxt[GROUPS];
  logic n_lock_r, n_lock_nxt;
  logic [GROUP_W-1:0] n_lock_group_r, n_lock_group_nxt;
  logic [GROUP_W:0] norms_left_r, norms_left_nxt;

  // Pivot, q and R' scaling
  logic best_valid_r, best_valid_nxt;
  logic [NORM_W-1:0] best_norm_r, best_norm_nxt;
  logic [COL_W-1:0] best_pos_r, best_pos_nxt;
  logic [COL_W-1:0] best_col_r, best_col_nxt;
  logic pivot_r, pivot_nxt;
  logic [COL_W-1:0] pivot_col_r, pivot_col_nxt;
  logic deficient_r, deficient_nxt;
  logic rsq_wait_r, rsq_wait_nxt;
  logic [TIMER_W-1:0] rsq_timer_r, rsq_timer_nxt;
  logic q_avail_r, q_avail_nxt;
  logic [CHUNK_W-1:0] q_count_r, q_count_nxt;
  logic q_ready_r, q_ready_nxt;
  logic [CHUNK_W-1:0] s_count_r, s_count_nxt;
  logic s_done_r, s_done_nxt;

  // Issue register
  logic iss_valid_r, iss_valid_nxt;
  logic [OP_W-1:0] iss_op_r, iss_op_nxt;
  logic [CHUNK_W-1:0] iss_chunk_r, iss_chunk_nxt;
  logic iss_first_r, iss_first_nxt;
  logic iss_last_r, iss_last_nxt;
  logic [GROUP_W-1:0] iss_group_r, iss_group_nxt;
  logic [COL_W-1:0] iss_col_r[LANE_COLS], iss_col_nxt[LANE_COLS];
  logic [LANE_COLS-1:0] iss_col_valid_r, iss_col_valid_nxt;

  // Group table from a column mask
  logic              grp_load;
  logic [NT_MAX-1:0] grp_mask;
  logic [ COL_W-1:0] grp_list  [NT_MAX];
  logic [   COL_W:0] grp_count;
  logic [ GROUP_W:0] grp_total;

  always_comb begin
    grp_count = '0;
    for (int t = 0; t < NT_MAX; t++) begin
      grp_list[t] = '0;
    end
    for (int c = 0; c < NT_MAX; c++) begin
      if (grp_mask[c]) begin
        grp_list[grp_count[COL_W-1:0]] = COL_W'(c);
        grp_count = grp_count + 1'b1;
      end
    end
    grp_total = (GROUP_W + 1)'((grp_count + (COL_W + 1)'(LANE_COLS - 1)) >> LANE_COLS_LOG);
  end

  // Pivot event
  logic [ COL_W-1:0] next_step;
  logic [NT_MAX-1:0] pivot_onehot;

  assign next_step    = (phase_r == PHASE_INIT) ? '0 : step_r + 1'b1;
  assign pivot_onehot = NT_MAX'(1) << best_col_r;

  always_comb begin
    grp_load = 1'b0;
    grp_mask = '0;
    if (i_start) begin
      grp_load = 1'b1;
      grp_mask = NT_MAX'((1 << i_nt) - 1);
    end else if (pivot_r) begin
      grp_load = 1'b1;
      grp_mask = cand_r & ~pivot_onehot;
    end
  end

  assign o_rsq_valid = pivot_r;
  assign o_rsq_x     = best_norm_r;

  // Running minimum of (norm, position). Keys are distinct because positions
  // are, so we compare every pair at once and keep the candidate that is below
  // all others.
  localparam int CANDS = LANE_COLS + 1;

  logic [NORM_W+COL_W-1:0] cand_key   [CANDS];
  logic [       CANDS-1:0] cand_valid;
  logic [       CANDS-1:0] cand_wins;
  logic [      NORM_W-1:0] min_norm;
  logic [       COL_W-1:0] min_pos;
  logic [       COL_W-1:0] min_col;

  always_comb begin
    cand_key[0]   = {best_norm_r, best_pos_r};
    cand_valid[0] = best_valid_r;
    for (int s = 0; s < LANE_COLS; s++) begin
      cand_key[s+1]   = {i_fb_norm[s], pos_r[i_fb_n_col[s]]};
      cand_valid[s+1] = i_fb_n_col_valid[s];
    end
    for (int i = 0; i < CANDS; i++) begin
      cand_wins[i] = cand_valid[i];
      for (int j = 0; j < CANDS; j++) begin
        if (j != i && cand_valid[j] && !(cand_key[i] < cand_key[j])) begin
          cand_wins[i] = 1'b0;
        end
      end
    end
    min_norm = best_norm_r;
    min_pos  = best_pos_r;
    min_col  = best_col_r;
    for (int s = 0; s < LANE_COLS; s++) begin
      if (cand_wins[s+1]) begin
        min_norm = i_fb_norm[s];
        min_pos  = pos_r[i_fb_n_col[s]];
        min_col  = i_fb_n_col[s];
      end
    end
  end

  // Next state
  always_comb begin
    phase_nxt         = phase_r;
    step_nxt          = step_r;
    nt_nxt            = nt_r;
    cand_nxt          = cand_r;
    pos_nxt           = pos_r;
    grp_col_nxt       = grp_col_r;
    grp_col_valid_nxt = grp_col_valid_r;
    grp_exists_nxt    = grp_exists_r;
    r_count_nxt       = r_count_r;
    r_done_nxt        = r_done_r;
    u_count_nxt       = u_count_r;
    u_done_nxt        = u_done_r;
    n_count_nxt       = n_count_r;
    n_lock_nxt        = n_lock_r;
    n_lock_group_nxt  = n_lock_group_r;
    norms_left_nxt    = norms_left_r;
    best_valid_nxt    = best_valid_r;
    best_norm_nxt     = best_norm_r;
    best_pos_nxt      = best_pos_r;
    best_col_nxt      = best_col_r;
    pivot_nxt         = 1'b0;
    pivot_col_nxt     = pivot_col_r;
    deficient_nxt     = deficient_r;
    rsq_wait_nxt      = rsq_wait_r;
    rsq_timer_nxt     = rsq_timer_r;
    q_avail_nxt       = q_avail_r;
    q_count_nxt       = q_count_r;
    q_ready_nxt       = q_ready_r;
    s_count_nxt       = s_count_r;
    s_done_nxt        = s_done_r;

    // Group table and a fresh scoreboard
    if (grp_load) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int s = 0; s < LANE_COLS; s++) begin
          grp_col_nxt[g][s]       = grp_list[g*LANE_COLS+s];
          grp_col_valid_nxt[g][s] = (COL_W + 1)'(g * LANE_COLS + s) < grp_count;
        end
        grp_exists_nxt[g] = (GROUP_W + 1)'(g) < grp_total;
        r_count_nxt[g]    = '0;
        u_count_nxt[g]    = '0;
        u_done_nxt[g]     = '0;
        n_count_nxt[g]    = '0;
      end
      r_done_nxt     = '0;
      n_lock_nxt     = 1'b0;
      norms_left_nxt = grp_total;
      best_valid_nxt = 1'b0;
    end

    if (i_start) begin
      phase_nxt    = PHASE_INIT;
      nt_nxt       = (COL_W + 1)'(i_nt);
      cand_nxt     = grp_mask;
      rsq_wait_nxt = 1'b0;
      q_avail_nxt  = 1'b0;
      q_ready_nxt  = 1'b0;
      s_count_nxt  = '0;
      s_done_nxt   = 1'b0;
      for (int c = 0; c < NT_MAX; c++) begin
        pos_nxt[c] = COL_W'(c);
      end
    end else begin
      // Issue bookkeeping
      if (iss_valid_r) begin
        case (iss_op_r)
          QR_OP_Q: begin
            q_count_nxt = q_count_r + 1'b1;
            if (iss_last_r) begin
              q_avail_nxt = 1'b0;
            end
          end
          QR_OP_R: r_count_nxt[iss_group_r] = r_count_r[iss_group_r] + 1'b1;
          QR_OP_U: u_count_nxt[iss_group_r] = u_count_r[iss_group_r] + 1'b1;
          QR_OP_N: begin
            n_count_nxt[iss_group_r] = n_count_r[iss_group_r] + 1'b1;
            n_lock_nxt               = iss_first_r;
            n_lock_group_nxt         = iss_group_r;
          end
          default: s_count_nxt = s_count_r + 1'b1;
        endcase
      end

      // Write-back pulses
      if (i_fb_r_valid) begin
        r_done_nxt[i_fb_r_group] = 1'b1;
      end
      if (i_fb_u_valid) begin
        u_done_nxt[i_fb_u_group][i_fb_u_chunk] = 1'b1;
      end
      if (i_fb_q_valid && i_fb_q_last) begin
        q_ready_nxt = 1'b1;
      end
      if (i_fb_s_valid && i_fb_s_last) begin
        s_done_nxt = 1'b1;
      end

      // Norms in, pivot chosen one cycle after the last
      if (i_fb_n_valid) begin
        best_valid_nxt = best_valid_r || i_fb_n_col_valid != '0;
        best_norm_nxt  = min_norm;
        best_pos_nxt   = min_pos;
        best_col_nxt   = min_col;
        norms_left_nxt = norms_left_r - 1'b1;
        pivot_nxt      = norms_left_r == (GROUP_W + 1)'(1);
      end

      // Pivot: swap positions, start the reciprocal square root
      if (pivot_r) begin
        phase_nxt     = PHASE_STEP;
        step_nxt      = next_step;
        cand_nxt      = grp_mask;
        pivot_col_nxt = best_col_r;
        deficient_nxt = best_norm_r < QR_RANK_MIN;
        rsq_wait_nxt  = 1'b1;
        rsq_timer_nxt = TIMER_W'(RSQ_LATENCY - 1);
        q_count_nxt   = '0;
        q_ready_nxt   = 1'b0;
        for (int c = 0; c < NT_MAX; c++) begin
          if (COL_W'(c) == best_col_r) begin
            pos_nxt[c] = next_step;
          end else if (pos_r[c] == next_step) begin
            pos_nxt[c] = best_pos_r;
          end
        end
      end else if (rsq_wait_r) begin
        // The result is out in the cycle the timer reaches zero, and the
        // first q cycle is issued in that cycle
        if (rsq_timer_r == '0) begin
          rsq_wait_nxt = 1'b0;
          q_avail_nxt  = Q_CYCLES > 1;
        end else begin
          rsq_timer_nxt = rsq_timer_r - 1'b1;
        end
      end
    end
  end

  // Issue selection for the next cycle
  logic              q_go;
  logic              s_allowed;
  logic [GROUPS-1:0] init_ready;
  logic [GROUPS-1:0] r_cand;
  logic [GROUPS-1:0] u_cand;
  logic [GROUPS-1:0] n_cand;

  function automatic logic [GROUP_W-1:0] lowest(input logic [GROUPS-1:0] cand);
    lowest = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (cand[g]) begin
        lowest = GROUP_W'(g);
      end
    end
  endfunction

  // A group's first norms wait until its columns and sigma are in. Both
  // inputs still show the previous job in the start cycle.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      init_ready[g] = i_sigma_done && !i_start;
      for (int s = 0; s < LANE_COLS; s++) begin
        if (grp_col_valid_nxt[g][s] && (COL_W + 1)'(grp_col_nxt[g][s]) >= i_cols_loaded) begin
          init_ready[g] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      r_cand[g] = phase_nxt == PHASE_STEP && q_ready_nxt && grp_exists_nxt[g] &&
          r_count_nxt[g] != CHUNK_W'(CHUNKS);
      u_cand[g] = phase_nxt == PHASE_STEP && r_done_nxt[g] && u_count_nxt[g] != CHUNK_W'(CHUNKS);
      if (n_lock_nxt) begin
        n_cand[g] = GROUP_W'(g) == n_lock_group_nxt &&
            (phase_nxt == PHASE_INIT || u_done_nxt[g][2]);
      end else begin
        n_cand[g] = grp_exists_nxt[g] && n_count_nxt[g] == '0 &&
            (phase_nxt == PHASE_INIT ? init_ready[g] : (u_done_nxt[g][0] && u_done_nxt[g][1]));
      end
    end
  end

  assign q_go = phase_nxt == PHASE_STEP && q_count_nxt != CHUNK_W'(Q_CYCLES) &&
      (q_avail_nxt || (rsq_wait_nxt && rsq_timer_nxt == '0));
  assign s_allowed = phase_nxt == PHASE_STEP && s_count_nxt != CHUNK_W'(S_CYCLES) &&
      ((step_nxt == COL_W'(nt_nxt - 1'b1)) ||
       (step_nxt == COL_W'(nt_nxt - (COL_W + 1)'(2)) && (r_done_nxt | ~grp_exists_nxt) == '1));

  always_comb begin
    iss_valid_nxt = 1'b1;
    iss_op_nxt    = QR_OP_S;
    iss_group_nxt = '0;
    iss_chunk_nxt = s_count_nxt;
    iss_first_nxt = s_count_nxt == '0;
    iss_last_nxt  = s_count_nxt == CHUNK_W'(S_CYCLES - 1);
    if (q_go) begin
      iss_op_nxt    = QR_OP_Q;
      iss_chunk_nxt = q_count_nxt;
      iss_first_nxt = q_count_nxt == '0;
      iss_last_nxt  = q_count_nxt == CHUNK_W'(Q_CYCLES - 1);
    end else if (r_cand != '0) begin
      iss_op_nxt    = QR_OP_R;
      iss_group_nxt = lowest(r_cand);
      iss_chunk_nxt = r_count_nxt[iss_group_nxt];
      iss_first_nxt = iss_chunk_nxt == '0;
      iss_last_nxt  = iss_chunk_nxt == CHUNK_W'(CHUNKS - 1);
    end else if (u_cand != '0) begin
      iss_op_nxt    = QR_OP_U;
      iss_group_nxt = lowest(u_cand);
      iss_chunk_nxt = u_count_nxt[iss_group_nxt];
      iss_first_nxt = iss_chunk_nxt == '0;
      iss_last_nxt  = iss_chunk_nxt == CHUNK_W'(CHUNKS - 1);
    end else if (n_cand != '0) begin
      iss_op_nxt    = QR_OP_N;
      iss_group_nxt = lowest(n_cand);
      iss_chunk_nxt = n_count_nxt[iss_group_nxt];
      iss_first_nxt = iss_chunk_nxt == '0;
      iss_last_nxt  = iss_chunk_nxt == CHUNK_W'(N_CHUNKS - 1);
    end else if (!s_allowed) begin
      iss_valid_nxt = 1'b0;
    end
    for (int s = 0; s < LANE_COLS; s++) begin
      iss_col_nxt[s] = (iss_op_nxt == QR_OP_Q) ? pivot_col_nxt : grp_col_nxt[iss_group_nxt][s];
    end
    iss_col_valid_nxt = grp_col_valid_nxt[iss_group_nxt];
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r      <= PHASE_IDLE;
      step_r       <= '0;
      nt_r         <= '0;
      cand_r       <= '0;
      grp_exists_r <= '0;
      r_done_r     <= '0;
      n_lock_r     <= 1'b0;
      norms_left_r <= '0;
      best_valid_r <= 1'b0;
      pivot_r      <= 1'b0;
      deficient_r  <= 1'b0;
      rsq_wait_r   <= 1'b0;
      rsq_timer_r  <= '0;
      q_avail_r    <= 1'b0;
      q_count_r    <= '0;
      q_ready_r    <= 1'b0;
      s_count_r    <= '0;
      s_done_r     <= 1'b0;
      iss_valid_r  <= 1'b0;
      for (int g = 0; g < GROUPS; g++) begin
        grp_col_valid_r[g] <= '0;
        r_count_r[g]       <= '0;
        u_count_r[g]       <= '0;
        u_done_r[g]        <= '0;
        n_count_r[g]       <= '0;
      end
      for (int c = 0; c < NT_MAX; c++) begin
        pos_r[c] <= COL_W'(c);
      end
    end else begin
      phase_r         <= phase_nxt;
      step_r          <= step_nxt;
      nt_r            <= nt_nxt;
      cand_r          <= cand_nxt;
      pos_r           <= pos_nxt;
      grp_col_valid_r <= grp_col_valid_nxt;
      grp_exists_r    <= grp_exists_nxt;
      r_count_r       <= r_count_nxt;
      r_done_r        <= r_done_nxt;
      u_count_r       <= u_count_nxt;
      u_done_r        <= u_done_nxt;
      n_count_r       <= n_count_nxt;
      n_lock_r        <= n_lock_nxt;
      norms_left_r    <= norms_left_nxt;
      best_valid_r    <= best_valid_nxt;
      pivot_r         <= pivot_nxt;
      deficient_r     <= deficient_nxt;
      rsq_wait_r      <= rsq_wait_nxt;
      rsq_timer_r     <= rsq_timer_nxt;
      q_avail_r       <= q_avail_nxt;
      q_count_r       <= q_count_nxt;
      q_ready_r       <= q_ready_nxt;
      s_count_r       <= s_count_nxt;
      s_done_r        <= s_done_nxt;
      iss_valid_r     <= iss_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    grp_col_r       <= grp_col_nxt;
    n_lock_group_r  <= n_lock_group_nxt;
    best_norm_r     <= best_norm_nxt;
    best_pos_r      <= best_pos_nxt;
    best_col_r      <= best_col_nxt;
    pivot_col_r     <= pivot_col_nxt;
    iss_op_r        <= iss_op_nxt;
    iss_chunk_r     <= iss_chunk_nxt;
    iss_first_r     <= iss_first_nxt;
    iss_last_r      <= iss_last_nxt;
    iss_group_r     <= iss_group_nxt;
    iss_col_r       <= iss_col_nxt;
    iss_col_valid_r <= iss_col_valid_nxt;
  end

  assign o_iss_valid = iss_valid_r;
  assign o_iss_op = iss_op_r;
  assign o_iss_chunk = iss_chunk_r;
  assign o_iss_first = iss_first_r;
  assign o_iss_last = iss_last_r;
  assign o_iss_group = iss_group_r;
  assign o_iss_col = iss_col_r;
  assign o_iss_col_valid = iss_col_valid_r;
  // q = SAT(RND(a y1, 20 - sh/2), 16). We scale y1 by 2^((sh/2) mod 4), which
  // is exact, so the lanes round at one of five positions 19 - 4 j with
  // j = sh/8 instead of at any of twenty.
  assign o_iss_y1 = deficient_r ? '0 : QR_Y1_W'(i_rsq_y1) << i_rsq_sh_half[Y1_SCALE_W-1:0];
  assign o_iss_shift = i_rsq_sh_half[SH_HALF_W-1:Y1_SCALE_W];

  assign o_done = phase_r == PHASE_STEP && step_r == COL_W'(nt_r - 1'b1) && q_ready_r && s_done_r;
  assign o_pos = pos_r;
  assign o_step = step_r;
  assign o_deficient = deficient_r;

`ifndef SYNTHESIS
  a_norm_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    iss_valid_r && iss_op_r == QR_OP_N && n_lock_r |-> iss_group_r == n_lock_group_r && !iss_first_r);

  a_norm_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fb_n_valid |-> norms_left_r != '0);

  a_r_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fb_r_valid |-> grp_exists_r[i_fb_r_group]);

  a_r_after_q :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    iss_valid_r && iss_op_r == QR_OP_R |-> q_ready_r);

  a_rsq_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsq_valid == (rsq_wait_r && rsq_timer_r == '0));
`endif

endmodule
