// A priori penalties of the list entries.
//
// Each real level gets a table with the penalty of every Gray code, the sum
// over its bits of the cost of that bit value, so an entry's penalty is one
// look-up per level and a sum over the levels. The tables are formed in user
// order and placed on the sorted levels when the permutation comes back from
// the soft store. After that one beat of survivors is looked up per cycle.
module jmd_soft_prior
  import jmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                              i_table,
    input mod_e                              i_mod,
    input logic [       NT_W-1:0]            i_nt,
    input logic [LLR_PER_VEC-1:0][LLR_W-1:0] i_llr,
    input logic [     NT_MAX-1:0][ NT_W-1:0] i_perm,

    input  logic                                                   i_lookup,
    input  logic [K_PER_CYCLE-1:0][NUM_LEVELS-1:0][BITS_MAX/2-1:0] i_gray,
    output logic [K_PER_CYCLE-1:0][   APR_P_W-1:0]                 o_penalty
);

  localparam int DIM_BITS = BITS_MAX / 2;
  localparam int CODES = 1 << DIM_BITS;
  localparam int COST_W = LLR_W - 1;
  localparam int CODE_PEN_W = $clog2(DIM_BITS * LLR_MAX + 1);

  typedef logic [CODES-1:0][CODE_PEN_W-1:0] table_t;
  typedef logic [DIM_BITS-1:0][COST_W-1:0] slot_cost_t;

  logic       [LLR_PER_VEC-1:0][ COST_W-1:0] cost_one;
  logic       [LLR_PER_VEC-1:0][ COST_W-1:0] cost_zero;
  slot_cost_t [     NT_MAX-1:0][        1:0] slot_one;
  slot_cost_t [     NT_MAX-1:0][        1:0] slot_zero;
  table_t     [     NT_MAX-1:0][        1:0] user_table;
  logic       [     NT_MAX-1:0][ NT_MAX-1:0] owner;
  table_t     [ NUM_LEVELS-1:0]              level_table;
  table_t     [ NUM_LEVELS-1:0]              table_r;
  logic       [K_PER_CYCLE-1:0][APR_P_W-1:0] penalty;
  logic       [K_PER_CYCLE-1:0][APR_P_W-1:0] penalty_r;

  // Bit costs
  // A bit at 1 costs max(0, L) and a bit at 0 max(0, -L), with L in -127..127.
  always_comb begin
    for (int j = 0; j < LLR_PER_VEC; j++) begin
      logic signed [LLR_W-1:0] llr;
      llr = $signed(i_llr[j]);
      cost_one[j] = (llr > 0) ? COST_W'(llr) : '0;
      cost_zero[j] = (llr < 0) ? COST_W'(-llr) : '0;
    end
  end

  // Costs by Gray bit position (0 the LSB) of each user's real levels. LLR
  // n of a mode with b bits per dimension belongs to user n / 2b, dimension
  // (n / b) mod 2, and position b - 1 - n mod b.
  always_comb begin
    slot_one  = '0;
    slot_zero = '0;
    for (int user = 0; user < NT_MAX; user++) begin
      for (int dim = 0; dim < 2; dim++) begin
        for (int pos = 0; pos < DIM_BITS; pos++) begin
          for (int m = 0; m < 3; m++) begin
            int bits;
            int n;
            bits = m + 1;
            n = user * 2 * bits + dim * bits + bits - 1 - pos;
            if (pos < bits && 32'(i_mod) == m) begin
              slot_one[user][dim][pos]  = cost_one[n];
              slot_zero[user][dim][pos] = cost_zero[n];
            end
          end
        end
      end
    end
  end

  // Tables in user order
  // The two upper positions are summed once for the four codes they take.
  always_comb begin
    for (int user = 0; user < NT_MAX; user++) begin
      for (int dim = 0; dim < 2; dim++) begin
        logic [CODES/2-1:0][CODE_PEN_W-1:0] upper;
        for (int code = 0; code < CODES / 2; code++) begin
          upper[code] = '0;
          for (int pos = 1; pos < DIM_BITS; pos++) begin
            upper[code] += CODE_PEN_W'(code[pos-1] ? slot_one[user][dim][pos] :
                                                     slot_zero[user][dim][pos]);
          end
        end
        for (int code = 0; code < CODES; code++) begin
          user_table[user][dim][code] = upper[code>>1] + CODE_PEN_W'(
              code[0] ? slot_one[user][dim][0] : slot_zero[user][dim][0]);
        end
      end
    end
  end

  // Sorted stream k carries user perm[k] when no later stream names the same
  // user, as in the output mapping. A user that no stream names adds the same
  // penalty to every entry, which changes neither the order nor a difference
  // of metrics, so it is left out.
  always_comb begin
    for (int k = 0; k < NT_MAX; k++) begin
      for (int user = 0; user < NT_MAX; user++) begin
        owner[k][user] = k < 32'(i_nt) && user < 32'(i_nt) && i_perm[k] == NT_W'(user);
        for (int later = k + 1; later < NT_MAX; later++) begin
          if (later < 32'(i_nt) && i_perm[later] == NT_W'(user)) begin
            owner[k][user] = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    level_table = '0;
    for (int k = 0; k < NT_MAX; k++) begin
      for (int dim = 0; dim < 2; dim++) begin
        for (int user = 0; user < NT_MAX; user++) begin
          if (owner[k][user]) begin
            level_table[2*k+dim] |= user_table[user][dim];
          end
        end
      end
    end
  end

  // Look-up
  always_comb begin
    for (int lane = 0; lane < K_PER_CYCLE; lane++) begin
      penalty[lane] = '0;
      for (int l = 0; l < NUM_LEVELS; l++) begin
        penalty[lane] += APR_P_W'(table_r[l][i_gray[lane][l]]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_table) begin
      table_r <= level_table;
    end
    if (i_lookup) begin
      penalty_r <= penalty;
    end
  end

  assign o_penalty = penalty_r;

`ifndef SYNTHESIS
  // The tables serve the four beats of their frame before the next frame
  // builds its own, at the earliest in the cycle of the last look-up
  a_tables_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_table |=> (i_lookup && !i_table) [* FRAME - 1] ##1 i_lookup);
  for (genvar j = 0; j < LLR_PER_VEC; j++) begin : g_llr
    a_llr_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_table |-> i_llr[j] != {1'b1, {(LLR_W - 1) {1'b0}}});
  end
`endif

endmodule
