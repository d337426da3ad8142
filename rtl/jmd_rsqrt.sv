// Pipelined reciprocal square root of a 40-bit integer, five stages.
//
// We normalize the input by an even shift, look up the seed y0 (and its
// square t, which the table also holds) and take one Newton step, so 1/sqrt(x)
// is about y1 * 2^(sh/2 - 34). Both products share one multiplier, so inputs
// must be at least three cycles apart. A tag travels with each input, and the
// outputs hold their value until the next result.
module jmd_rsqrt #(
    parameter  int TAG_W   = 1,
    localparam int LATENCY = 5
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  logic [jmd_pkg::QR_NORM_W-1:0] i_x,
    input  logic [             TAG_W-1:0] i_tag,
    output logic                          o_valid,
    output logic [                   5:0] o_sh,
    output logic [    jmd_pkg::RSQ_W-1:0] o_f,
    output logic [    jmd_pkg::RSQ_W-1:0] o_y1,
    output logic [             TAG_W-1:0] o_tag
);

  import jmd_pkg::*;

  localparam int X_W = QR_NORM_W;
  localparam int F_W = RSQ_W;
  localparam int SH_W = 6;
  localparam logic [F_W:0] THREE_HALVES = 17'd49152;

  logic [LATENCY-1:0] valid_r;
  logic [  TAG_W-1:0] tag_r    [LATENCY];
  logic [   SH_W-1:0] sh_r     [LATENCY];

  // Normalization
  logic [   SH_W-1:0] norm_sh;
  logic [    F_W-1:0] norm_f;
  logic [    F_W-1:0] norm_f_r;

  always_comb begin
    norm_sh = '0;
    for (int s = 2; s < X_W; s += 2) begin
      if ((i_x >> (X_W - s)) == '0) begin
        norm_sh = SH_W'(s);
      end
    end
    norm_f = F_W'((i_x << norm_sh) >> (X_W - F_W));
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      norm_f_r <= norm_f;
    end
  end

  // Seed lookup
  logic [F_W-1:0] seed_y0;
  logic [F_W-1:0] seed_t;
  logic [F_W-1:0] seed_y0_r;
  logic [F_W-1:0] seed_t_r;
  logic [F_W-1:0] seed_f_r;

  jmd_rsqrt_table u_table (
      .i_addr(norm_f_r[F_W-1-:8]),
      .o_y0  (seed_y0),
      .o_t   (seed_t)
  );

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      seed_y0_r <= seed_y0;
      seed_t_r  <= seed_t;
      seed_f_r  <= norm_f_r;
    end
  end

  // One multiplier serves f t (stage 2) and y0 v (stage 4)
  logic [  F_W-1:0] mul_a;
  logic [  F_W-1:0] mul_b;
  logic [2*F_W-1:0] product;

  // u = f t >> 16
  logic [  F_W-1:0] u_r;
  logic [  F_W-1:0] u_y0_r;
  logic [  F_W-1:0] u_f_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      u_r    <= product[2*F_W-1:F_W];
      u_y0_r <= seed_y0_r;
      u_f_r  <= seed_f_r;
    end
  end

  // v = 3 * 2^14 - u. u stays below 2^15 for every normalized f, so v is
  // positive and fits 16 bits.
  logic [F_W-1:0] v;
  logic [F_W-1:0] v_r;
  logic [F_W-1:0] v_y0_r;
  logic [F_W-1:0] v_f_r;

  assign v = F_W'(THREE_HALVES - {1'b0, u_r});

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      v_r    <= v;
      v_y0_r <= u_y0_r;
      v_f_r  <= u_f_r;
    end
  end

  // y1 = min(y0 v >> 15, 65535)
  logic [F_W-1:0] y1_r;
  logic [F_W-1:0] y1_f_r;

  assign mul_a   = valid_r[1] ? seed_f_r : v_y0_r;
  assign mul_b   = valid_r[1] ? seed_t_r : v_r;
  assign product = mul_a * mul_b;

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      if (product[2*F_W-1]) begin
        y1_r <= '1;
      end else begin
        y1_r <= product[2*F_W-2-:F_W];
      end
      y1_f_r <= v_f_r;
    end
  end

  // Side band
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      tag_r[0] <= i_tag;
      sh_r[0]  <= norm_sh;
    end
    for (int s = 1; s < LATENCY; s++) begin
      if (valid_r[s-1]) begin
        tag_r[s] <= tag_r[s-1];
        sh_r[s]  <= sh_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_sh    = sh_r[LATENCY-1];
  assign o_f     = y1_f_r;
  assign o_y1    = y1_r;
  assign o_tag   = tag_r[LATENCY-1];

`ifndef SYNTHESIS
  a_spaced_inputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(valid_r[1] && valid_r[3]));
`endif

endmodule
