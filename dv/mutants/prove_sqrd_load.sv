// Proof that jmd_sqrd loads channel entries into feed rows only, for jobs
// whose Nr the register block accepts (4 to NR_MAX). The jmd_sqrd_matrix load
// guard then never sees a load into a sigma row.
module prove_sqrd_load
  import jmd_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_job_start,
    input qr_job_t             i_job,
    input logic                i_wr_ready,
    input logic [AXI_DW-1:0]   i_hbuf_rd_data,
    input logic [EPOCH_W-1:0]  i_ctx_epoch   [NUM_CTX]
);

  localparam int LOAD_W = HBUF_BEAT_ENTRIES;
  localparam int ROW_W = $clog2(NR_MAX + NT_MAX);

  logic init_r = 1'b1;

  jmd_sqrd u_sqrd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job_start    (i_job_start),
      .i_job          (i_job),
      .o_qr_ready     (),
      .o_hbuf_rd      (),
      .o_hbuf_rd_ctx  (),
      .o_hbuf_rd_beat (),
      .i_hbuf_rd_data (i_hbuf_rd_data),
      .o_hbuf_free    (),
      .o_hbuf_free_ctx(),
      .o_wr_valid     (),
      .i_wr_ready     (i_wr_ready),
      .o_wr_store     (),
      .o_wr_ctx       (),
      .o_wr_bank      (),
      .o_wr_half      (),
      .o_wr_data      (),
      .o_done         (),
      .o_done_ctx     (),
      .o_done_bank    (),
      .o_done_cycles  (),
      .i_ctx_epoch    (i_ctx_epoch),
      .o_ctx_busy     ()
  );

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Reset first, then only jobs the register block would accept
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_job_start) assume (i_job.mode.nr >= NR_W'(4) && i_job.mode.nr <= NR_W'(NR_MAX));
  end

  // The slot and the running job keep an accepted Nr, so a loaded row is a feed row
  always_comb begin
    if (!init_r) begin
      if (u_sqrd.u_job.slot_valid_r) assert (u_sqrd.u_job.slot_job_r.nr <= NR_W'(NR_MAX));
      if (u_sqrd.u_load.rd_valid_r || u_sqrd.u_load.ret_valid_r != '0) begin
        assert (u_sqrd.u_job.job_r.nr <= NR_W'(NR_MAX));
      end
    end
  end

  // Every slot does load the last feed row, so the proof is not vacuous
  for (genvar m = 0; m < LOAD_W; m++) begin : g_slot
    always_comb begin
      if (!init_r && u_sqrd.u_load.ld_valid_r[m]) assert (u_sqrd.u_load.ld_row_r[m] < NR_MAX);
      if (!init_r) begin
        cover (u_sqrd.u_load.ld_valid_r[m] && u_sqrd.u_load.ld_row_r[m] == ROW_W'(NR_MAX - LOAD_W + m));
      end
    end
  end

endmodule
