// Share account of one resource (pipeline slots or QR engine time).
//
// Every context has a committed-rate token bucket, a ceiling token bucket and
// a deficit counter, all charged with what the context used. A pick serves,
// round robin, first a requester whose committed bucket holds a whole token,
// then one with deficit credit. When none has credit but a blocked backlogged
// context still has some, a requester may borrow down to minus one quantum,
// so the blocked context keeps its turn. Otherwise every deficit gains a
// quantum (weight x 2^UNIT_W) and a requester less than one quantum in debt
// goes first. A context whose ceiling bucket is empty is never picked.
module jmd_sched_share
  import jmd_pkg::*;
#(
    parameter  int UNIT_W   = 4,
    parameter  int CHARGE_W = 5,
    parameter  int PICKS    = 1,
    localparam int TIER_W   = 2
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic [         4:0] i_weight       [NUM_CTX],
    input  logic [         7:0] i_rate         [NUM_CTX],
    input  logic [         7:0] i_ceil         [NUM_CTX],
    input  logic [ NUM_CTX-1:0] i_flush,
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

  localparam logic [TIER_W-1:0] TIER_COMMIT = 2'd0;
  localparam logic [TIER_W-1:0] TIER_CREDIT = 2'd1;
  localparam logic [TIER_W-1:0] TIER_REFILL = 2'd2;
  localparam logic [TIER_W-1:0] TIER_BORROW = 2'd3;

  // Buckets count tokens with nine fractional bits. They hold at most two
  // quantum units (the burst) and go down to minus one unit.
  localparam int FRAC_W = 9;
  localparam int BKT_W = UNIT_W + FRAC_W + 3;
  localparam logic signed [BKT_W-1:0] BKT_CAP = BKT_W'(2 << (UNIT_W + FRAC_W));
  localparam logic signed [BKT_W-1:0] BKT_FLOOR = -BKT_W'(1 << (UNIT_W + FRAC_W));
  localparam logic signed [BKT_W-1:0] BKT_TOKEN = BKT_W'(1 << FRAC_W);

  // A deficit goes up to one quantum and, through borrowing, down to one
  // quantum and one charge below zero.
  localparam int WEIGHT_MAX = 16;
  localparam int DEF_W = UNIT_W + 6;
  localparam logic signed [DEF_W-1:0] DEF_FLOOR = -DEF_W'((WEIGHT_MAX + 1) << UNIT_W);

  if (CHARGE_W > UNIT_W + 1) begin : g_bad_charge
    $error("jmd_sched_share charges must fit in one quantum unit");
  end
  if ((NUM_CTX & (NUM_CTX - 1)) != 0) begin : g_bad_ctx
    $error("jmd_sched_share needs a power-of-two NUM_CTX");
  end

  logic signed [  BKT_W-1:0] commit_r     [NUM_CTX];
  logic signed [  BKT_W-1:0] ceiling_r    [NUM_CTX];
  logic signed [  DEF_W-1:0] deficit_r    [NUM_CTX];
  logic        [  CTX_W-1:0] commit_ptr_r;
  logic        [  CTX_W-1:0] credit_ptr_r;

  logic        [        4:0] weight       [NUM_CTX];
  logic signed [  DEF_W-1:0] quantum      [NUM_CTX];
  logic        [NUM_CTX-1:0] commit_ok_r;
  logic        [NUM_CTX-1:0] ceiling_ok_r;
  logic        [NUM_CTX-1:0] credit_r;
  logic        [NUM_CTX-1:0] borrow_ok_r;
  logic                      holding;
  logic                      refill;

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

  // Weights outside 1..16 are taken as the nearest legal value
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_weight[c] == '0) begin
        weight[c] = 5'd1;
      end else if (i_weight[c] > 5'(WEIGHT_MAX)) begin
        weight[c] = 5'(WEIGHT_MAX);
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
  localparam int RATE_SHIFT = FRAC_W - 8;
  localparam logic signed [BKT_W-1:0] COMMIT_MARGIN = BKT_W'(3);

  logic signed [BKT_W-1:0] commit_fill[NUM_CTX];

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      commit_fill[c] = (i_rate[c] == '0) ? '0 :
          $signed(BKT_W'(i_rate[c]) << RATE_SHIFT) + COMMIT_MARGIN;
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
        commit_ok_r[c]  <= (i_rate[c] != '0) && (commit_r[c] >= BKT_TOKEN) && !i_flush[c];
        ceiling_ok_r[c] <= (i_ceil[c] == '0) || (ceiling_r[c] >= BKT_TOKEN) || i_flush[c];
        credit_r[c]     <= (deficit_r[c] > 0) && !i_flush[c];
        borrow_ok_r[c]  <= (deficit_r[c] + quantum[c] > 0) || i_flush[c];
      end
    end
  end

  assign holding = (i_backlog & credit_r & ceiling_ok_r) != '0;

  // Picks
  always_comb begin
    for (int p = 0; p < PICKS; p++) begin
      logic [NUM_CTX-1:0] req;
      logic [NUM_CTX-1:0] commit_req;
      logic [NUM_CTX-1:0] credit_req;
      logic [NUM_CTX-1:0] borrow_req;
      req = i_req[p] & ceiling_ok_r;
      commit_req = req & commit_ok_r;
      credit_req = req & credit_r;
      borrow_req = req & borrow_ok_r;
      o_pick_valid[p] = req != '0;
      if (commit_req != '0) begin
        o_pick_ctx[p]  = rr_pick(commit_req, commit_ptr_r);
        o_pick_tier[p] = TIER_COMMIT;
      end else if (credit_req != '0) begin
        o_pick_ctx[p]  = rr_pick(credit_req, credit_ptr_r);
        o_pick_tier[p] = TIER_CREDIT;
      end else if (holding && borrow_req != '0) begin
        o_pick_ctx[p]  = rr_pick(borrow_req, credit_ptr_r);
        o_pick_tier[p] = TIER_BORROW;
      end else begin
        o_pick_ctx[p]  = rr_pick((borrow_req != '0) ? borrow_req : req, credit_ptr_r);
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
        ceiling_sum = ceiling_r[c] + $signed(BKT_W'(i_tick ? i_ceil[c] : 8'd0) << RATE_SHIFT) -
            $signed(BKT_W'(charge) << FRAC_W);

        // A refill tops a deficit up by one quantum, to one quantum at most
        deficit_add = refill ? quantum[c] : '0;
        deficit_base = (refill && deficit_r[c] > 0) ? '0 : deficit_r[c];
        deficit_sum = deficit_base + deficit_add - $signed(DEF_W'(charge));

        if (i_flush[c]) begin
          commit_r[c]  <= BKT_CAP;
          ceiling_r[c] <= BKT_CAP;
          deficit_r[c] <= '0;
        end else begin
          commit_r[c] <= (commit_sum > BKT_CAP) ? BKT_CAP :
                         (commit_sum < BKT_FLOOR) ? BKT_FLOOR : commit_sum;
          ceiling_r[c] <= (ceiling_sum > BKT_CAP) ? BKT_CAP :
                          (ceiling_sum < BKT_FLOOR) ? BKT_FLOOR : ceiling_sum;
          deficit_r[c] <= (deficit_sum < DEF_FLOOR) ? DEF_FLOOR : deficit_sum;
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
  a_charge_within_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_charge |-> 32'(i_charge_amount) <= (32'd1 << UNIT_W));

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_check
    a_deficit_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        deficit_r[c] >= DEF_FLOOR && deficit_r[c] <= $signed(
        DEF_W'(WEIGHT_MAX << UNIT_W)
    ));

    a_bucket_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        commit_r[c] >= BKT_FLOOR && commit_r[c] <= BKT_CAP
        && ceiling_r[c] >= BKT_FLOOR && ceiling_r[c] <= BKT_CAP);
  end
`endif

endmodule
