// Re-sort of the list by a posteriori metric, with each bit's counter-hypothesis.
//
// All pairs of entries are compared in one cycle, so the new order is kept as
// a matrix of which entry comes first instead of a moved list. The decision
// is the entry ahead of every other. For a bit, the counter-hypothesis is the
// valid entry other than the decision that has no entry with its own bit value
// ahead of it, because every entry ahead of the first differing one agrees with
// the decision. This keeps the decision's bits off the search path.
module jmd_soft_sort
  import jmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                             i_start,
    input logic [K_MAX-1:0]                                 i_valid,
    input logic [K_MAX-1:0][   APR_M_W-1:0]                 i_post,
    input logic [K_MAX-1:0][NUM_LEVELS-1:0][BITS_MAX/2-1:0] i_gray,

    output logic [NUM_LEVELS-1:0][BITS_MAX/2-1:0]             o_decision,
    output logic [   APR_M_W-1:0]                             o_best,
    output logic [NUM_LEVELS-1:0][BITS_MAX/2-1:0]             o_found,
    output logic [NUM_LEVELS-1:0][BITS_MAX/2-1:0][KIDX_W-1:0] o_rank,
    output logic [     K_MAX-1:0][   APR_M_W-1:0]             o_post
);

  localparam int DIM_BITS = BITS_MAX / 2;

  logic [     K_MAX-1:0][   K_MAX-1:0]             ahead;
  logic [     K_MAX-1:0]                           first;
  logic [NUM_LEVELS-1:0][DIM_BITS-1:0]             decision;
  logic [   APR_M_W-1:0]                           best;
  logic [NUM_LEVELS-1:0][DIM_BITS-1:0][ K_MAX-1:0] counter;
  logic [NUM_LEVELS-1:0][DIM_BITS-1:0]             found;
  logic [NUM_LEVELS-1:0][DIM_BITS-1:0][KIDX_W-1:0] rank;

  // Order
  // ahead[i][j] is set when entry i comes before entry j: valid before
  // invalid, then the smaller metric, then the lower list rank.
  always_comb begin
    for (int i = 0; i < K_MAX; i++) begin
      for (int j = 0; j < K_MAX; j++) begin
        if (i == j) begin
          ahead[i][j] = 1'b0;
        end else if (i < j) begin
          ahead[i][j] = !i_valid[j] || (i_valid[i] && i_post[i] <= i_post[j]);
        end else begin
          ahead[i][j] = i_valid[i] && (!i_valid[j] || i_post[i] < i_post[j]);
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < K_MAX; i++) begin
      first[i] = 1'b1;
      for (int j = 0; j < K_MAX; j++) begin
        if (j != i) begin
          first[i] &= ahead[i][j];
        end
      end
    end
  end

  // Decision
  always_comb begin
    decision = '0;
    best = '0;
    for (int i = 0; i < K_MAX; i++) begin
      if (first[i]) begin
        decision |= i_gray[i];
        best |= i_post[i];
      end
    end
  end

  // Counter-hypotheses
  // The search runs on bit vectors over the entries, because a plain loop over
  // every level, bit and pair of entries exceeds the elaborators' unroll limit
  // in the full build.
  logic [     K_MAX-1:0][   K_MAX-1:0]            ahead_of;
  logic [NUM_LEVELS-1:0][DIM_BITS-1:0][K_MAX-1:0] ones;

  always_comb begin
    for (int i = 0; i < K_MAX; i++) begin
      for (int j = 0; j < K_MAX; j++) begin
        ahead_of[i][j] = ahead[j][i];
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LEVELS; l++) begin
      for (int g = 0; g < DIM_BITS; g++) begin
        for (int j = 0; j < K_MAX; j++) begin
          ones[l][g][j] = i_gray[j][l][g];
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LEVELS; l++) begin
      for (int g = 0; g < DIM_BITS; g++) begin
        for (int i = 0; i < K_MAX; i++) begin
          logic [K_MAX-1:0] same;
          same = i_gray[i][l][g] ? ones[l][g] : ~ones[l][g];
          counter[l][g][i] = i_valid[i] && !first[i] && !(|(ahead_of[i] & same));
        end
        found[l][g] = |counter[l][g];
        rank[l][g]  = '0;
        for (int i = 0; i < K_MAX; i++) begin
          if (counter[l][g][i]) begin
            rank[l][g] |= KIDX_W'(i);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      o_decision <= decision;
      o_best <= best;
      o_found <= found;
      o_rank <= rank;
      o_post <= i_post;
    end
  end

`ifndef SYNTHESIS
  // Sort key: invalid entries last in list order, whatever their metric
  function automatic logic [APR_M_W+KIDX_W:0] sort_key(int i);
    return {!i_valid[i], i_valid[i] ? i_post[i] : APR_M_W'(0), KIDX_W'(i)};
  endfunction

  logic [K_MAX-1:0][KIDX_W:0] place;
  logic                       place_is_permutation;
  logic                       place_is_ordered;
  logic                       counter_is_first;

  // Place of each entry in the new order: the number of entries ahead of it
  always_comb begin
    for (int i = 0; i < K_MAX; i++) begin
      place[i] = '0;
      for (int j = 0; j < K_MAX; j++) begin
        place[i] += (KIDX_W + 1)'(ahead[j][i]);
      end
    end
  end

  always_comb begin
    place_is_permutation = 1'b1;
    place_is_ordered = 1'b1;
    for (int i = 0; i < K_MAX; i++) begin
      for (int j = 0; j < K_MAX; j++) begin
        if (i != j && place[i] == place[j]) begin
          place_is_permutation = 1'b0;
        end
        if (place[i] < place[j] && sort_key(i) >= sort_key(j)) begin
          place_is_ordered = 1'b0;
        end
      end
      if (place[i] >= (KIDX_W + 1)'(K_MAX)) begin
        place_is_permutation = 1'b0;
      end
    end
  end

  // The counter-hypothesis of every bit against a plain scan of the new order
  always_comb begin
    counter_is_first = 1'b1;
    for (int l = 0; l < NUM_LEVELS; l++) begin
      for (int g = 0; g < DIM_BITS; g++) begin
        logic seen;
        seen = 1'b0;
        for (int p = 0; p < K_MAX; p++) begin
          for (int i = 0; i < K_MAX; i++) begin
            if (place[i] == (KIDX_W + 1)'(p) && i_valid[i] && !seen
                && i_gray[i][l][g] != decision[l][g]) begin
              seen = 1'b1;
              if (!counter[l][g][i]) begin
                counter_is_first = 1'b0;
              end
            end
          end
        end
        if (seen != found[l][g] || !$onehot0(counter[l][g])) begin
          counter_is_first = 1'b0;
        end
      end
    end
  end

  a_decision_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> $onehot(first));
  a_decision_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> |(first & i_valid));
  a_order_is_permutation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> place_is_permutation);
  a_order_is_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> place_is_ordered);
  a_counter_is_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> counter_is_first);
`endif

endmodule
