// AXI4 read master of the job queue, shared by every context.
//
// Each context offers at most one read request, and a round-robin arbiter takes
// one per cycle while a tracker is free, the context is below its outstanding
// limit and QUIESCE is clear. The tracker index is the ARID, and the request
// waits in a two-entry queue for ARREADY. Read data is matched to its tracker by
// RID and handed on with the request tag and the beat's index in its burst.
module jmd_axi_rd
  import jmd_pkg::*;
#(
    parameter  int TAG_W       = 8,
    localparam int BEAT_ADDR_W = AXI_AW - 4,
    localparam int LEN_W       = 8,
    localparam int LIMIT_W     = 4
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // requests
    input  logic [    NUM_CTX-1:0] i_req_valid,
    input  logic [BEAT_ADDR_W-1:0] i_req_addr  [NUM_CTX],
    input  logic [      LEN_W-1:0] i_req_len   [NUM_CTX],
    input  logic [      TAG_W-1:0] i_req_tag   [NUM_CTX],
    output logic [    NUM_CTX-1:0] o_req_grant,
    input  logic [    LIMIT_W-1:0] i_axi_limit [NUM_CTX],
    input  logic                   i_quiesce,
    output logic                   o_quiesced,
    input  logic [    NUM_CTX-1:0] i_ctx_flush,
    output logic [    NUM_CTX-1:0] o_ctx_reads,
    // AXI4 read channels
    output logic                   o_m_arvalid,
    input  logic                   i_m_arready,
    output logic [     AXI_AW-1:0] o_m_araddr,
    output logic [    AXI_IDW-1:0] o_m_arid,
    output logic [      LEN_W-1:0] o_m_arlen,
    output logic [            2:0] o_m_arsize,
    output logic [            1:0] o_m_arburst,
    input  logic                   i_m_rvalid,
    output logic                   o_m_rready,
    input  logic [     AXI_DW-1:0] i_m_rdata,
    input  logic [    AXI_IDW-1:0] i_m_rid,
    input  logic [            1:0] i_m_rresp,
    input  logic                   i_m_rlast,
    // read data, one beat per cycle
    output logic                   o_beat_valid,
    output logic [      CTX_W-1:0] o_beat_ctx,
    output logic [      TAG_W-1:0] o_beat_tag,
    output logic [      LEN_W-1:0] o_beat_index,
    output logic [     AXI_DW-1:0] o_beat_data,
    output logic                   o_beat_error,
    output logic                   o_beat_drop
);

  localparam int OUT_W = $clog2(AXI_TRACKERS + 1);
  localparam int AR_W = AXI_IDW + BEAT_ADDR_W + LEN_W;
  localparam int AR_QUEUE_DEPTH = 2;
  localparam int AR_COUNT_W = $clog2(AR_QUEUE_DEPTH + 1);
  localparam logic [2:0] SIZE_16_BYTES = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // Trackers
  logic [AXI_TRACKERS-1:0] trk_busy_r;
  logic [AXI_TRACKERS-1:0] trk_failed_r;
  logic [AXI_TRACKERS-1:0] trk_flushed_r;
  logic [       CTX_W-1:0] trk_ctx_r       [AXI_TRACKERS];
  logic [       TAG_W-1:0] trk_tag_r       [AXI_TRACKERS];
  logic [       LEN_W-1:0] trk_index_r     [AXI_TRACKERS];
  logic [     AXI_IDW-1:0] trk_free_idx;
  logic                    trk_free_any;

  // Arbitration
  logic [       OUT_W-1:0] outstanding_r   [     NUM_CTX];
  logic [       OUT_W-1:0] outstanding_nxt [     NUM_CTX];
  logic [     NUM_CTX-1:0] below_limit;
  logic [     NUM_CTX-1:0] arb_req;
  logic [     NUM_CTX-1:0] arb_grant;
  logic [       CTX_W-1:0] arb_grant_idx;
  logic                    arb_grant_valid;
  logic                    issue_open;
  logic                    grant;

  // Address queue
  logic                    ar_push_ready;
  logic [        AR_W-1:0] ar_push_data;
  logic [        AR_W-1:0] ar_pop_data;
  logic [  AR_COUNT_W-1:0] ar_count;
  logic [ BEAT_ADDR_W-1:0] ar_beat_addr;

  // Read data
  logic                    r_valid_r;
  logic [     AXI_IDW-1:0] r_id_r;
  logic [      AXI_DW-1:0] r_data_r;
  logic                    r_failed_r;
  logic                    r_last_r;
  logic                    r_take;
  logic                    r_failed;
  logic                    r_drop;
  logic [       CTX_W-1:0] r_ctx;
  logic                    beat_valid_r;
  logic [       CTX_W-1:0] beat_ctx_r;
  logic [       TAG_W-1:0] beat_tag_r;
  logic [       LEN_W-1:0] beat_index_r;
  logic [      AXI_DW-1:0] beat_data_r;
  logic                    beat_error_r;
  logic                    beat_drop_r;

  // Free tracker, lowest index first
  always_comb begin
    trk_free_idx = '0;
    for (int t = AXI_TRACKERS - 1; t >= 0; t--) begin
      if (!trk_busy_r[t]) begin
        trk_free_idx = AXI_IDW'(t);
      end
    end
  end

  assign trk_free_any = !(&trk_busy_r);

  // Request arbitration
  assign issue_open   = trk_free_any && ar_push_ready && !i_quiesce;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      arb_req[c] = i_req_valid[c] && issue_open && below_limit[c];
    end
  end

  jmd_rr_arb #(
      .N(NUM_CTX)
  ) u_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (arb_req),
      .i_advance    (1'b1),
      .o_grant      (arb_grant),
      .o_grant_idx  (arb_grant_idx),
      .o_grant_valid(arb_grant_valid)
  );

  assign grant = arb_grant_valid;
  assign o_req_grant = arb_grant;

  // Address queue
  assign ar_push_data = {trk_free_idx, i_req_addr[arb_grant_idx], i_req_len[arb_grant_idx]};

  jmd_fifo #(
      .WIDTH(AR_W),
      .DEPTH(AR_QUEUE_DEPTH)
  ) u_ar_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(grant),
      .o_push_ready(ar_push_ready),
      .i_push_data (ar_push_data),
      .o_pop_valid (o_m_arvalid),
      .i_pop_ready (i_m_arready),
      .o_pop_data  (ar_pop_data),
      .o_count     (ar_count)
  );

  assign {o_m_arid, ar_beat_addr, o_m_arlen} = ar_pop_data;
  assign o_m_araddr = {ar_beat_addr, 4'h0};
  assign o_m_arsize = SIZE_16_BYTES;
  assign o_m_arburst = BURST_INCR;

  // The queue occupancy is not needed, and EXOKAY counts as OKAY
  logic unused_ar_count;
  logic unused_exokay;

  assign unused_ar_count = ^ar_count;
  assign unused_exokay = i_m_rresp[0];

  // Read data register
  assign o_m_rready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_m_rvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_m_rvalid) begin
      r_id_r <= i_m_rid;
      r_data_r <= i_m_rdata;
      r_failed_r <= i_m_rresp[1];
      r_last_r <= i_m_rlast;
    end
  end

  // Tracker lookup
  // A burst that has seen an error keeps being accepted but is marked dropped,
  // and so is every beat of a context that was flushed while it was in flight.
  // A beat whose RID names no open read is ignored.
  assign r_take = r_valid_r && trk_busy_r[r_id_r];
  assign r_ctx = trk_ctx_r[r_id_r];
  assign r_failed = r_failed_r;
  assign r_drop = trk_failed_r[r_id_r] || trk_flushed_r[r_id_r] || i_ctx_flush[r_ctx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= r_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_take) begin
      beat_ctx_r   <= r_ctx;
      beat_tag_r   <= trk_tag_r[r_id_r];
      beat_index_r <= trk_index_r[r_id_r];
      beat_data_r  <= r_data_r;
      beat_error_r <= r_failed && !r_drop;
      beat_drop_r  <= r_drop;
    end
  end

  assign o_beat_valid = beat_valid_r;
  assign o_beat_ctx   = beat_ctx_r;
  assign o_beat_tag   = beat_tag_r;
  assign o_beat_index = beat_index_r;
  assign o_beat_data  = beat_data_r;
  assign o_beat_error = beat_error_r;
  assign o_beat_drop  = beat_drop_r;

  // Tracker state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_busy_r    <= '0;
      trk_failed_r  <= '0;
      trk_flushed_r <= '0;
      for (int t = 0; t < AXI_TRACKERS; t++) begin
        trk_ctx_r[t] <= '0;
      end
    end else begin
      for (int t = 0; t < AXI_TRACKERS; t++) begin
        if (trk_busy_r[t] && i_ctx_flush[trk_ctx_r[t]]) begin
          trk_flushed_r[t] <= 1'b1;
        end
      end
      if (r_take) begin
        if (r_failed) begin
          trk_failed_r[r_id_r] <= 1'b1;
        end
        if (r_last_r) begin
          trk_busy_r[r_id_r] <= 1'b0;
        end
      end
      if (grant) begin
        trk_busy_r[trk_free_idx]    <= 1'b1;
        trk_failed_r[trk_free_idx]  <= 1'b0;
        trk_flushed_r[trk_free_idx] <= 1'b0;
        trk_ctx_r[trk_free_idx]     <= arb_grant_idx;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_take) begin
      trk_index_r[r_id_r] <= trk_index_r[r_id_r] + 1'b1;
    end
    if (grant) begin
      trk_index_r[trk_free_idx] <= '0;
      trk_tag_r[trk_free_idx]   <= i_req_tag[arb_grant_idx];
    end
  end

  // Outstanding reads per context, counted from the grant to the last beat
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      outstanding_nxt[c] = outstanding_r[c] + OUT_W'(arb_grant[c]) -
          OUT_W'(r_take && r_last_r && r_ctx == CTX_W'(c));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        outstanding_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        outstanding_r[c] <= outstanding_nxt[c];
      end
    end
  end

  // Limit check against the AXI_LIMIT of this cycle. Reads above a lowered
  // limit complete as usual and hold off new ones until the count is below it.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      below_limit[c] = outstanding_r[c] < OUT_W'(i_axi_limit[c]);
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_ctx_reads[c] = outstanding_r[c] != '0;
    end
  end

  // Quiesce
  assign o_quiesced = i_quiesce && (trk_busy_r == '0);

`ifndef SYNTHESIS
  logic [AXI_TRACKERS-1:0] issued_r;

  // IDs handed to the interconnect and not yet closed by their last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= '0;
    end else begin
      if (r_take && r_last_r) begin
        issued_r[r_id_r] <= 1'b0;
      end
      if (o_m_arvalid && i_m_arready) begin
        issued_r[o_m_arid] <= 1'b1;
      end
    end
  end

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(
      {o_m_araddr, o_m_arid, o_m_arlen}
  ));
  a_arid_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_arvalid && i_m_arready |-> !issued_r[o_m_arid] && trk_busy_r[o_m_arid]);
  a_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_arvalid |-> 9'(o_m_araddr[11:4]) + 9'(o_m_arlen) < 9'd256);
  a_grant_tracker_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |-> !trk_busy_r[trk_free_idx]);
  a_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant |-> outstanding_r[arb_grant_idx] < OUT_W'(i_axi_limit[arb_grant_idx]));
  a_rid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> trk_busy_r[r_id_r]);
  a_quiesce_no_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_quiesce |-> !grant);
`endif

endmodule
