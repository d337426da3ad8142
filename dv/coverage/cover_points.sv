// Test-plan cover points of jmd_top, bound into the coverage build only
module jmd_cover_points
  import jmd_pkg::*;
#(
    parameter int READY_W = $clog2(EGR_WORDS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Issue and retire
    input logic     i_issue_valid,
    input vec_tag_t i_issue_tag,
    input logic     i_retire_valid,
    input vec_tag_t i_retire_tag,

    // Level chain
    input logic     [NUM_LEVELS:0]   i_chain_valid,
    input surv_t    [K_PER_CYCLE-1:0] i_chain_surv [NUM_LEVELS+1],

    // Banks and contexts
    input bank_info_t i_bank_info [NUM_CTX][2],
    input ctx_state_e i_ctx_state [NUM_CTX],

    // QR diagonal
    input logic i_diag_valid,
    input logic i_diag_deficient,

    // AXI read channels
    input logic               i_arvalid,
    input logic               i_arready,
    input logic [AXI_IDW-1:0] i_arid,
    input logic               i_rvalid,
    input logic               i_rready,
    input logic [AXI_IDW-1:0] i_rid,
    input logic [        1:0] i_rresp,
    input logic               i_rlast,

    // LLR stream and credits
    input logic                    i_llr_tvalid,
    input logic                    i_llr_tready,
    input logic [LLR_PER_BEAT-1:0] i_llr_tkeep,
    input logic                    i_llr_tlast,
    input logic [       CTX_W-1:0] i_llr_tid,
    input logic [     NUM_CTX-1:0] i_llr_credit,
    input logic [     READY_W-1:0] i_llr_ready  [NUM_CTX]
);

  localparam int IDS = 2 ** AXI_IDW;

  // Mode of every issued vector
  covergroup cg_issue @(posedge i_clk);
    cp_mod: coverpoint i_issue_tag.mod iff (i_rst_n && i_issue_valid) {
      bins qpsk = {MOD_QPSK};
      bins qam16 = {MOD_QAM16};
      bins qam64 = {MOD_QAM64};
    }
    cp_k: coverpoint i_issue_tag.k iff (i_rst_n && i_issue_valid) {
      bins k4 = {K_4};
      bins k8 = {K_8};
      bins k16 = {K_16};
    }
    cp_nt: coverpoint i_issue_tag.nt iff (i_rst_n && i_issue_valid) {
      bins nt2 = {2};
      bins nt3 = {3};
      bins nt4 = {4};
      bins nt5 = {5};
      bins nt6 = {6};
      bins nt7 = {7};
      bins nt8 = {8};
    }
    cx_mod_k_nt: cross cp_mod, cp_k, cp_nt;
  endgroup

  cg_issue issue_cov = new;

  // Saturated survivor on a level stage output, over the four beats of a frame
  logic [NUM_LEVELS:1][2:0] beat_r;
  logic [NUM_LEVELS:1]      sat_stage;

  always_ff @(posedge i_clk) begin
    for (int s = 1; s <= NUM_LEVELS; s++) begin
      beat_r[s] <= i_rst_n ? {beat_r[s][1:0], i_chain_valid[s]} : '0;
    end
  end

  always_comb begin
    for (int s = 1; s <= NUM_LEVELS; s++) begin
      sat_stage[s] = 1'b0;
      if (i_chain_valid[s] || beat_r[s] != '0) begin
        for (int i = 0; i < K_PER_CYCLE; i++) begin
          if (i_chain_surv[s][i].valid && i_chain_surv[s][i].metric == METRIC_SAT) begin
            sat_stage[s] = 1'b1;
          end
        end
      end
    end
  end

  // Bank steps from DRAINING straight to LOADING
  bank_state_e bank_prev_r     [NUM_CTX][2];
  logic        drain_to_load;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int b = 0; b < 2; b++) begin
        bank_prev_r[c][b] <= i_rst_n ? i_bank_info[c][b].state : BANK_FREE;
      end
    end
  end

  always_comb begin
    drain_to_load = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int b = 0; b < 2; b++) begin
        if (bank_prev_r[c][b] == BANK_DRAINING && i_bank_info[c][b].state == BANK_LOADING) begin
          drain_to_load = 1'b1;
        end
      end
    end
  end

  // Context reset entered with issued vectors not yet retired
  logic       [31:0] in_flight_r   [NUM_CTX];
  ctx_state_e        ctx_prev_r    [NUM_CTX];
  logic              reset_in_flight;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!i_rst_n) begin
        in_flight_r[c] <= '0;
        ctx_prev_r[c]  <= CTX_DISABLED;
      end else begin
        in_flight_r[c] <= in_flight_r[c]
            + 32'(i_issue_valid && i_issue_tag.ctx == CTX_W'(c))
            - 32'(i_retire_valid && i_retire_tag.ctx == CTX_W'(c));
        ctx_prev_r[c] <= i_ctx_state[c];
      end
    end
  end

  always_comb begin
    reset_in_flight = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_ctx_state[c] == CTX_RESETTING && ctx_prev_r[c] != CTX_RESETTING && in_flight_r[c] != '0) begin
        reset_in_flight = 1'b1;
      end
    end
  end

  // AXI read order: issue stamps and bursts under way per ID. A burst is out
  // of order when it starts before an older one has started.
  logic        ar_take;
  logic        r_take;
  logic [31:0] stamp_r;
  logic [31:0] id_stamp_r [IDS];
  logic [ IDS-1:0] open_r;
  logic [ IDS-1:0] started_r;
  logic        r_out_of_order;
  logic        r_interleaved;

  assign ar_take = i_arvalid && i_arready;
  assign r_take  = i_rvalid && i_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_r   <= '0;
      open_r    <= '0;
      started_r <= '0;
    end else begin
      if (ar_take) begin
        stamp_r            <= stamp_r + 1'b1;
        id_stamp_r[i_arid] <= stamp_r;
        open_r[i_arid]     <= 1'b1;
      end
      if (r_take) begin
        started_r[i_rid] <= !i_rlast;
        if (i_rlast) begin
          open_r[i_rid] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    r_out_of_order = 1'b0;
    r_interleaved  = 1'b0;
    for (int id = 0; id < IDS; id++) begin
      if (r_take && AXI_IDW'(id) != i_rid) begin
        if (!started_r[i_rid] && open_r[id] && !started_r[id]
            && id_stamp_r[id] < id_stamp_r[i_rid]) begin
          r_out_of_order = 1'b1;
        end
        if (open_r[id] && started_r[id]) begin
          r_interleaved = 1'b1;
        end
      end
    end
  end

  // A context out of LLR credit with words waiting while another one sends
  logic llr_take;
  logic credit_withheld;

  assign llr_take = i_llr_tvalid && i_llr_tready;

  always_comb begin
    credit_withheld = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (llr_take && i_llr_tid != CTX_W'(c) && !i_llr_credit[c] && i_llr_ready[c] != '0) begin
        credit_withheld = 1'b1;
      end
    end
  end

  // Cover points
  c_metric_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sat_stage != '0);
  c_zero_column :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_diag_valid && i_diag_deficient);
  c_bank_draining_to_loading :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drain_to_load);
  c_axi_out_of_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_out_of_order);
  c_axi_interleaved :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_interleaved);
  c_axi_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_take && i_rresp == 2'b10);
  c_ctx_reset_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reset_in_flight);
  c_credit_withheld :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) credit_withheld);
  c_partial_last_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) llr_take && i_llr_tlast && !(&i_llr_tkeep));

  // The harness main does not write coverage data, so the final block does
  import "DPI-C" function void jmd_coverage_write();

  final jmd_coverage_write();

endmodule

bind jmd_top jmd_cover_points u_cover_points (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_issue_valid   (issue_valid),
    .i_issue_tag     (issue_tag),
    .i_retire_valid  (soft_valid),
    .i_retire_tag    (soft_vec.tag),
    .i_chain_valid   (chain_valid),
    .i_chain_surv    (chain_surv),
    .i_bank_info     (bank_info),
    .i_ctx_state     (ctx_state),
    .i_diag_valid    (u_sqrd.u_scalar.i_diag_valid),
    .i_diag_deficient(u_sqrd.u_scalar.i_diag_deficient),
    .i_arvalid       (o_m_arvalid),
    .i_arready       (i_m_arready),
    .i_arid          (o_m_arid),
    .i_rvalid        (i_m_rvalid),
    .i_rready        (o_m_rready),
    .i_rid           (i_m_rid),
    .i_rresp         (i_m_rresp),
    .i_rlast         (i_m_rlast),
    .i_llr_tvalid    (o_llr_tvalid),
    .i_llr_tready    (i_llr_tready),
    .i_llr_tkeep     (o_llr_tkeep),
    .i_llr_tlast     (o_llr_tlast),
    .i_llr_tid       (o_llr_tid),
    .i_llr_credit    (u_egress.u_out.o_credit_one),
    .i_llr_ready     (u_egress.u_rsv.ready_r)
);
