// Units joined plainly, through feedthroughs and in a loop
module jmd_top (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_ext,
    output logic o_ext
);

  logic fit, slow, near, near_out, far, far_out, long_in, long_mid, long_out, back;

  jmd_src u_src (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_fit  (fit),
      .o_slow (slow),
      .o_near (near),
      .o_far  (far),
      .o_long (long_in)
  );

  jmd_mid u_mid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_near (near),
      .o_near (near_out),
      .i_far  (far),
      .o_far  (far_out),
      .i_long (long_in),
      .o_long (long_mid),
      .i_ext  (i_ext),
      .o_ext  (o_ext)
  );

  jmd_hop u_hop (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_long (long_mid),
      .o_long (long_out),
      .i_back (back),
      .o_back (back)
  );

  jmd_dst u_dst (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_fit  (fit),
      .i_slow (slow),
      .i_near (near_out),
      .i_far  (far_out),
      .i_long (long_out)
  );

endmodule
