// Share account of one resource (pipeline slots or QR engine time). Each
// context has a committed-rate bucket, a ceiling bucket and a deficit, all
// charged with what the context used. A pick serves the committed context
// owed the most tokens first, then deficit credit (round robin, or the most
// credit first with MOST_CREDIT), then a borrow or a refill, never past a
// ceiling.
// i_change gives a context in debt one unit of credit, so a context whose
// RATE was rewritten is served in its next turn of the credit tier. With
// MOST_CREDIT that context also goes first in the credit order, and keeps
// its unit of credit, until it is served outside the committed tier.
// With LATE_CHARGE a use is charged some time after its grant, so a bucket
// must also hold the largest charge of every grant still unpaid, and no
// charge is ever clipped at the bucket floor.
module jmd_sched_share
  import jmd_pkg::*;
#(
    parameter  int UNIT_W      = 4,
    parameter  int CHARGE_W    = 5,
    parameter  int PICKS       = 1,
    parameter  bit MOST_CREDIT = 1'b0,
    parameter  bit LATE_CHARGE = 1'b0,
    localparam int TIER_W      = SHARE_TIER_W
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic [WEIGHT_W-1:0] i_weight       [NUM_CTX],
    input  logic [  RATE_W-1:0] i_rate         [NUM_CTX],
    input  logic [  RATE_W-1:0] i_ceil         [NUM_CTX],
    input  logic [ NUM_CTX-1:0] i_flush,
    input  logic [ NUM_CTX-1:0] i_change,
    input  logic                i_tick,
    input  logic                i_grant,
    input  logic [   CTX_W-1:0] i_grant_ctx,
    input  logic [  TIER_W-1:0] i_grant_tier,
    input  logic                i_charge,
    input  logic [   CTX_W-1:0] i_charge_ctx,
    input  logic [CHARGE_W-1:0] i_charge_amount,
    input  logic [ NUM_CTX-1:0] i_backlog,
    input  logic [ NUM_CTX-1:0] i_req          [  PICKS],
    output logic [   PICKS-1:0] o_pick_valid,
    output logic [   CTX_W-1:0] o_pick_ctx     [  PICKS],
    output logic [  TIER_W-1:0] o_pick_tier    [  PICKS]
);

  localparam logic [TIER_W-1:0] TIER_COMMIT = TIER_W'(0);
  localparam logic [TIER_W-1:0] TIER_CREDIT = TIER_W'(1);
  localparam logic [TIER_W-1:0] TIER_REFILL = TIER_W'(2);
  localparam logic [TIER_W-1:0] TIER_BORROW = TIER_W'(3);

  // Buckets count tokens with nine fractional bits. They hold at most two
  // quantum units (the burst) and go down to minus one unit.
  localparam int FRAC_W = RATE_W + 1;
  localparam int BKT_UNITS = 2;
  localparam int BKT_W = UNIT_W + FRAC_W + $clog2(BKT_UNITS) + 2;
  localparam logic signed [BKT_W-1:0] BKT_CAP = BKT_W'(BKT_UNITS << (UNIT_W + FRAC_W));
  localparam logic signed [BKT_W-1:0] BKT_FLOOR = -BKT_W'(1 << (UNIT_W + FRAC_W));
  localparam logic signed [BKT_W-1:0] BKT_TOKEN = BKT_W'(1 << FRAC_W);
  localparam int TOKEN_W = BKT_W - FRAC_W;
  localparam int KEY_W = TOKEN_W + 1;

  // A deficit goes up to one quantum and, through borrowing, down to one
  // quantum and one charge below zero.
  localparam int DEF_W = UNIT_W + $clog2(WEIGHT_MAX + 1) + 1;
  localparam logic signed [DEF_W-1:0] DEF_FLOOR = -DEF_W'((WEIGHT_MAX + 1) << UNIT_W);
  localparam logic signed [DEF_W-1:0] DEF_LIFT = DEF_W'(1);

  // Both orders share one compare tree function, so the keys are padded to
  // the wider of the two. The most-credit key carries the turn flag on top.
  localparam int CREDIT_KEY_W = DEF_W + int'(MOST_CREDIT);
  localparam int ORDER_W = (KEY_W > CREDIT_KEY_W) ? KEY_W : CREDIT_KEY_W;

  // Unpaid grants. A bucket at one token can pay one more grant at the
  // largest charge without reaching the floor, and the cap of two units
  // admits no more than three unpaid grants.
  localparam int UNPAID_MAX = BKT_UNITS + 1;
  localparam int UNPAID_W = $clog2(UNPAID_MAX + 1);
  localparam logic signed [BKT_W-1:0] CHARGE_MAX = BKT_W'(((1 << CHARGE_W) - 1) << FRAC_W);

  if (CHARGE_W > UNIT_W + 1) begin : g_bad_charge
    $error("jmd_sched_share charges must fit in one quantum unit");
  end
  if (LATE_CHARGE && CHARGE_W > UNIT_W) begin : g_bad_late_charge
    $error("jmd_sched_share late charges must stay below one quantum unit");
  end
  if ((NUM_CTX & (NUM_CTX - 1)) != 0) begin : g_bad_ctx
    $error("jmd_sched_share needs a power-of-two NUM_CTX");
  end

  logic signed [   BKT_W-1:0] commit_r     [NUM_CTX];
  logic signed [   BKT_W-1:0] ceiling_r    [NUM_CTX];
  logic signed [   DEF_W-1:0] deficit_r    [NUM_CTX];
  logic        [   CTX_W-1:0] commit_ptr_r;
  logic        [ ORDER_W-1:0] owed         [NUM_CTX];
  logic        [   CTX_W-1:0] credit_ptr_r;
  logic        [ NUM_CTX-1:0] turn_r;
  logic        [ ORDER_W-1:0] credit_key   [NUM_CTX];

  logic        [WEIGHT_W-1:0] weight       [NUM_CTX];
  logic signed [   DEF_W-1:0] quantum      [NUM_CTX];
  logic signed [   BKT_W-1:0] need         [NUM_CTX];
  logic        [ NUM_CTX-1:0] commit_ok_r;
  logic        [ NUM_CTX-1:0] ceiling_ok_r;
  logic        [ NUM_CTX-1:0] credit_r;
  logic        [ NUM_CTX-1:0] borrow_ok_r;
  logic                       holding;
  logic                       refill;
  logic        [ NUM_CTX-1:0] commit_req   [  PICKS];
  logic        [ NUM_CTX-1:0] credit_req   [  PICKS];
  logic        [ NUM_CTX-1:0] borrow_req   [  PICKS];

  // First requester after the last one served, wrapping around
  function automatic logic [CTX_W-1:0] rr_pick(logic [NUM_CTX-1:0] req, logic [CTX_W-1:0] last);
    logic [NUM_CTX-1:0] above;
    logic [NUM_CTX-1:0] pool;
    logic [NUM_CTX-1:0] onehot;
    logic [  CTX_W-1:0] index;
    above  = ~((NUM_CTX'(2) << last) - NUM_CTX'(1));
    pool   = ((req & above) != '0) ? (req & above) : req;
    onehot = pool & (~pool + NUM_CTX'(1));
    index  = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (onehot[c]) begin
        index = index | CTX_W'(c);
      end
    end
    return index;
  endfunction

  // Requester with the largest key, lowest index among equal keys. The
  // comparisons form a tree, so the path grows with log2(NUM_CTX).
  function automatic logic [CTX_W-1:0] largest_key(logic [NUM_CTX-1:0] req,
                                                   logic [ORDER_W-1:0] key[NUM_CTX]);
    logic [NUM_CTX-1:0] valid;
    logic [  CTX_W-1:0] index [NUM_CTX];
    logic [ORDER_W-1:0] best  [NUM_CTX];
    for (int c = 0; c < NUM_CTX; c++) begin
      valid[c] = req[c];
      index[c] = CTX_W'(c);
      best[c]  = key[c];
    end
    for (int step = 1; step < NUM_CTX; step = step * 2) begin
      for (int c = 0; c + step < NUM_CTX; c = c + 2 * step) begin
        if (valid[c+step] && (!valid[c] || best[c+step] > best[c])) begin
          index[c] = index[c+step];
          best[c]  = best[c+step];
        end
        valid[c] = valid[c] || valid[c+step];
      end
    end
    return index[0];
  endfunction

  // Weights outside 1..16 are taken as the nearest legal value
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_weight[c] == '0) begin
        weight[c] = WEIGHT_W'(WEIGHT_MIN);
      end else if (i_weight[c] > WEIGHT_W'(WEIGHT_MAX)) begin
        weight[c] = WEIGHT_W'(WEIGHT_MAX);
      end else begin
        weight[c] = i_weight[c];
      end
      quantum[c] = $signed(DEF_W'(weight[c]) << UNIT_W);
    end
  end

  // Committed refill. The bucket fills 1.5/256 of a token per tick faster than
  // the rate asks. In the slot account this makes up for the wait behind a
  // group in progress, so a backlogged context gets its rate in every
  // 16,384-cycle window and not just on average.
  localparam int RATE_SHIFT = FRAC_W - RATE_W;
  localparam logic signed [BKT_W-1:0] COMMIT_MARGIN = BKT_W'(RATE_MARGIN_HALVES);

  logic signed [BKT_W-1:0] commit_fill[NUM_CTX];

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      commit_fill[c] = (i_rate[c] == '0) ? '0 :
          $signed(BKT_W'(i_rate[c]) << RATE_SHIFT) + COMMIT_MARGIN;
    end
  end

  // Grants not yet charged. A flush clears them, which also covers a job
  // that a context reset retires without a charge.
  if (LATE_CHARGE) begin : g_unpaid
    logic [UNPAID_W-1:0] unpaid_r[NUM_CTX];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int c = 0; c < NUM_CTX; c++) begin
          unpaid_r[c] <= '0;
        end
      end else begin
        for (int c = 0; c < NUM_CTX; c++) begin
          logic granted;
          logic paid;
          granted = i_grant && i_grant_ctx == CTX_W'(c);
          paid = i_charge && i_charge_ctx == CTX_W'(c) && unpaid_r[c] != '0;
          if (i_flush[c]) begin
            unpaid_r[c] <= '0;
          end else if (granted && !paid) begin
            unpaid_r[c] <= unpaid_r[c] + 1'b1;
          end else if (paid && !granted) begin
            unpaid_r[c] <= unpaid_r[c] - 1'b1;
          end
        end
      end
    end

    always_comb begin
      for (int c = 0; c < NUM_CTX; c++) begin
        need[c] = BKT_TOKEN + $signed(BKT_W'(unpaid_r[c])) * CHARGE_MAX;
      end
    end
  end else begin : g_paid
    always_comb begin
      for (int c = 0; c < NUM_CTX; c++) begin
        need[c] = BKT_TOKEN;
      end
    end
  end

  // Status, a cycle behind the counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_ok_r  <= '0;
      ceiling_ok_r <= '0;
      credit_r     <= '0;
      borrow_ok_r  <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        commit_ok_r[c]  <= (i_rate[c] != '0) && (commit_r[c] >= need[c]) && !i_flush[c];
        ceiling_ok_r[c] <= (i_ceil[c] == '0) || (ceiling_r[c] >= need[c]) || i_flush[c];
        credit_r[c]     <= (deficit_r[c] > 0) && !i_flush[c];
        borrow_ok_r[c]  <= (deficit_r[c] + quantum[c] > 0) || i_flush[c];
      end
    end
  end

  assign holding = (i_backlog & credit_r & ceiling_ok_r) != '0;

  // Committed order: whole tokens owed, offset so that the key is unsigned,
  // then whether the context comes after the one served last
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      logic [TOKEN_W-1:0] tokens;
      tokens  = TOKEN_W'(commit_r[c] >>> FRAC_W);
      owed[c] = ORDER_W'({tokens ^ (TOKEN_W'(1) << (TOKEN_W - 1)), CTX_W'(c) > commit_ptr_r});
    end
  end

  // Turn owed after a RATE change, in the most-credit order only. A late
  // charge of a job granted before the change would otherwise take the
  // lifted deficit negative again, and a context lifted to one unit would
  // wait for every context holding more to spend down.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !MOST_CREDIT) begin
      turn_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_flush[c]) begin
          turn_r[c] <= 1'b0;
        end else if (i_change[c]) begin
          turn_r[c] <= 1'b1;
        end else if (i_grant && i_grant_ctx == CTX_W'(c) && i_grant_tier != TIER_COMMIT) begin
          turn_r[c] <= 1'b0;
        end
      end
    end
  end

  // Credit order: turn owed, deficit, then whether the context comes after
  // the one served last. The credit flag is a cycle older than the deficit,
  // so a deficit that has just gone negative must count as none.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      logic [DEF_W-2:0] credit;
      credit = deficit_r[c][DEF_W-1] ? '0 : deficit_r[c][DEF_W-2:0];
      credit_key[c] = ORDER_W'({turn_r[c], credit, CTX_W'(c) > credit_ptr_r});
    end
  end

  // Picks
  always_comb begin
    for (int p = 0; p < PICKS; p++) begin
      logic [NUM_CTX-1:0] req;
      req = i_req[p] & ceiling_ok_r;
      commit_req[p] = req & commit_ok_r;
      credit_req[p] = req & credit_r;
      borrow_req[p] = req & borrow_ok_r;
      o_pick_valid[p] = req != '0;
      if (commit_req[p] != '0) begin
        o_pick_ctx[p]  = largest_key(commit_req[p], owed);
        o_pick_tier[p] = TIER_COMMIT;
      end else if (credit_req[p] != '0) begin
        o_pick_ctx[p] = MOST_CREDIT ? largest_key(credit_req[p], credit_key) :
            rr_pick(credit_req[p], credit_ptr_r);
        o_pick_tier[p] = TIER_CREDIT;
      end else if (holding && borrow_req[p] != '0) begin
        o_pick_ctx[p]  = rr_pick(borrow_req[p], credit_ptr_r);
        o_pick_tier[p] = TIER_BORROW;
      end else begin
        o_pick_ctx[p]  = rr_pick((borrow_req[p] != '0) ? borrow_req[p] : req, credit_ptr_r);
        o_pick_tier[p] = TIER_REFILL;
      end
    end
  end

  // Buckets and deficits
  assign refill = i_grant && (i_grant_tier == TIER_REFILL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        commit_r[c]  <= BKT_CAP;
        ceiling_r[c] <= BKT_CAP;
        deficit_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic [CHARGE_W-1:0] charge;
        logic signed [BKT_W-1:0] commit_sum;
        logic signed [BKT_W-1:0] ceiling_sum;
        logic signed [DEF_W-1:0] deficit_base;
        logic signed [DEF_W-1:0] deficit_add;
        logic signed [DEF_W-1:0] deficit_sum;

        charge = (i_charge && i_charge_ctx == CTX_W'(c)) ? i_charge_amount : '0;

        commit_sum = commit_r[c] + (i_tick ? commit_fill[c] : '0) -
            $signed(BKT_W'(charge) << FRAC_W);
        ceiling_sum = ceiling_r[c] + $signed(BKT_W'(i_tick ? i_ceil[c] : '0) << RATE_SHIFT) -
            $signed(BKT_W'(charge) << FRAC_W);

        // A refill tops a deficit up by one quantum, to one quantum at most
        deficit_add = refill ? quantum[c] : '0;
        deficit_base = (refill && deficit_r[c] > 0) ? '0 : deficit_r[c];
        deficit_sum = deficit_base + deficit_add - $signed(DEF_W'(charge));
        if (deficit_sum < DEF_FLOOR) begin
          deficit_sum = DEF_FLOOR;
        end
        if ((i_change[c] || turn_r[c]) && deficit_sum < DEF_LIFT) begin
          deficit_sum = DEF_LIFT;
        end

        if (i_flush[c]) begin
          commit_r[c]  <= BKT_CAP;
          ceiling_r[c] <= BKT_CAP;
          deficit_r[c] <= '0;
        end else begin
          commit_r[c] <= (commit_sum > BKT_CAP) ? BKT_CAP :
                         (commit_sum < BKT_FLOOR) ? BKT_FLOOR : commit_sum;
          ceiling_r[c] <= (ceiling_sum > BKT_CAP) ? BKT_CAP :
                          (ceiling_sum < BKT_FLOOR) ? BKT_FLOOR : ceiling_sum;
          deficit_r[c] <= deficit_sum;
        end
      end
    end
  end

  // Round-robin pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_ptr_r <= CTX_W'(NUM_CTX - 1);
      credit_ptr_r <= CTX_W'(NUM_CTX - 1);
    end else if (i_grant) begin
      if (i_grant_tier == TIER_COMMIT) begin
        commit_ptr_r <= i_grant_ctx;
      end else begin
        credit_ptr_r <= i_grant_ctx;
      end
    end
  end

`ifndef SYNTHESIS
  logic [NUM_CTX-1:0] lifted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lifted_r <= '0;
    end else begin
      lifted_r <= i_change & ~i_flush;
    end
  end

  // No credit requester holds more than the one picked
  if (MOST_CREDIT) begin : g_most_credit
    for (genvar p = 0; p < PICKS; p++) begin : g_pick
      for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
        a_most_credit :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            o_pick_tier[p] == TIER_CREDIT && credit_req[p][c]
            |-> credit_key[c][ORDER_W-1:1] <= credit_key[o_pick_ctx[p]][ORDER_W-1:1]);
      end
    end
  end

  if (LATE_CHARGE) begin : g_unpaid_check
    localparam int PICK_AGE = 4;

    // A grant whose pick saw no ceiling was not paid for in the ceiling
    // bucket, so its charge may still clip there
    logic [ NUM_CTX-1:0] unchecked_r;
    logic [PICK_AGE-1:0] no_ceiling_r[NUM_CTX];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        unchecked_r <= '0;
        for (int c = 0; c < NUM_CTX; c++) begin
          no_ceiling_r[c] <= '1;
        end
      end else begin
        for (int c = 0; c < NUM_CTX; c++) begin
          logic granted;
          granted = i_grant && i_grant_ctx == CTX_W'(c);
          no_ceiling_r[c] <= {no_ceiling_r[c][PICK_AGE-2:0], i_ceil[c] == '0};
          if (i_flush[c]) begin
            unchecked_r[c] <= 1'b0;
          end else if (granted && (no_ceiling_r[c] != '0 || i_ceil[c] == '0)) begin
            unchecked_r[c] <= 1'b1;
          end else if (g_unpaid.unpaid_r[c] == '0 && !granted) begin
            unchecked_r[c] <= 1'b0;
          end
        end
      end
    end

    for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
      a_unpaid_no_wrap :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_grant && i_grant_ctx == CTX_W'(c) |-> int'(g_unpaid.unpaid_r[c]) < UNPAID_MAX);

      a_charge_was_granted :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_charge && i_charge_ctx == CTX_W'(c) |-> g_unpaid.unpaid_r[c] != '0);

      // The committed bucket may still reach its floor through grants of
      // the other tiers, which is what bounds a committed context's debt
      a_ceiling_not_clipped :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_charge && i_charge_ctx == CTX_W'(c) && !i_flush[c] && i_ceil[c] != '0
          && !unchecked_r[c] |=> ceiling_r[c] > BKT_FLOOR);
    end
  end

  a_charge_within_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_charge |-> int'(i_charge_amount) <= (1 << UNIT_W));

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_check
    a_deficit_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        deficit_r[c] >= DEF_FLOOR && deficit_r[c] <= $signed(
        DEF_W'(WEIGHT_MAX << UNIT_W)
    ));

    a_change_lifts_deficit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lifted_r[c] |-> deficit_r[c] >= DEF_LIFT);

    a_turn_keeps_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) turn_r[c] |-> deficit_r[c] >= DEF_LIFT);

    a_bucket_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        commit_r[c] >= BKT_FLOOR && commit_r[c] <= BKT_CAP
        && ceiling_r[c] >= BKT_FLOOR && ceiling_r[c] <= BKT_CAP);
  end
`endif

endmodule
