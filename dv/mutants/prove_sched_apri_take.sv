// Proof that jmd_sched_apri holds the flag of the group it takes in every cycle of a take
module prove_sched_apri_take
  import jmd_pkg::*;
#(
    localparam int LLRS_W = $clog2(LLR_PER_VEC + 1)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [ APR_CNT_W-1:0] i_apr_stored   [NUM_CTX],
    input logic [   NUM_CTX-1:0] i_apr_end_valid,
    input logic [APR_LLRS_W-1:0] i_apr_end_llrs [NUM_CTX],
    input logic                  i_load,
    input logic [     CTX_W-1:0] i_load_ctx,
    input logic                  i_load_bank,
    input logic [ BLK_LEN_W-1:0] i_load_len,
    input logic [    LLRS_W-1:0] i_load_llrs,
    input logic [   NUM_CTX-1:0] i_flagged,
    input logic [   NUM_CTX-1:0] i_bank,
    input logic [    LLRS_W-1:0] i_llrs         [NUM_CTX],
    input logic [   NUM_CTX-1:0] i_last,
    input logic                  i_spec_sample,
    input logic [     CTX_W-1:0] i_spec_ctx,
    input logic                  i_spec_last,
    input logic                  i_start,
    input logic [     CTX_W-1:0] i_start_ctx,
    input logic                  i_start_last,
    input logic                  i_sample,
    input logic [   NUM_CTX-1:0] i_check,
    input logic [   NUM_CTX-1:0] i_busy,
    input logic [   NUM_CTX-1:0] i_runs,
    input logic [   NUM_CTX-1:0] i_ctx_flush
);

  logic init_r = 1'b1;
  logic flag_r;

  jmd_sched_apri u_apri (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_apr_stored   (i_apr_stored),
      .i_apr_end_valid(i_apr_end_valid),
      .i_apr_end_llrs (i_apr_end_llrs),
      .o_apr_pop      (),
      .o_apr_pop_ctx  (),
      .i_load         (i_load),
      .i_load_ctx     (i_load_ctx),
      .i_load_bank    (i_load_bank),
      .i_load_len     (i_load_len),
      .i_load_llrs    (i_load_llrs),
      .i_flagged      (i_flagged),
      .i_bank         (i_bank),
      .i_llrs         (i_llrs),
      .i_last         (i_last),
      .o_ok           (),
      .i_spec_sample  (i_spec_sample),
      .i_spec_ctx     (i_spec_ctx),
      .i_spec_last    (i_spec_last),
      .o_spec_ok      (),
      .i_start        (i_start),
      .i_start_ctx    (i_start_ctx),
      .i_start_last   (i_start_last),
      .i_sample       (i_sample),
      .i_check        (i_check),
      .i_busy         (i_busy),
      .i_runs         (i_runs),
      .i_ctx_flush    (i_ctx_flush),
      .o_stop         (),
      .o_fault        (),
      .o_fault_ctx    ()
  );

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Flag of the last started group, as the unchanged register keeps it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_r <= 1'b0;
    end else if (i_start) begin
      flag_r <= i_flagged[i_start_ctx];
    end
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
  end

  // Every read of take_apri_r is qualified by take_r
  always_comb begin
    if (!init_r && u_apri.take_r) assert (u_apri.take_apri_r == flag_r);
    if (!init_r) cover (u_apri.take_r && u_apri.take_apri_r);
  end

endmodule
