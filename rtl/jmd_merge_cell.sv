// Compare-exchange of two records ordered by the key in their upper bits
module jmd_merge_cell #(
    parameter int WIDTH = 34,
    parameter int KEY_W = 30
) (
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    output logic [WIDTH-1:0] o_lo,
    output logic [WIDTH-1:0] o_hi
);

  logic swap;

  assign swap = i_a[WIDTH-1-:KEY_W] > i_b[WIDTH-1-:KEY_W];
  assign o_lo = swap ? i_b : i_a;
  assign o_hi = swap ? i_a : i_b;

endmodule
