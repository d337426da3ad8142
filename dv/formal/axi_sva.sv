// Concurrent assertions of the jmd_axi_rd formal properties
module axi_sva
  import jmd_pkg::*;
#(
    parameter  int TAG_W   = 2,
    localparam int LEN_W   = 8,
    localparam int LIMIT_W = 4
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [NUM_CTX-1:0] i_req_valid,
    input logic [  TAG_W-1:0] i_req_tag   [NUM_CTX],
    input logic [NUM_CTX-1:0] i_grant,
    input logic [LIMIT_W-1:0] i_axi_limit [NUM_CTX],
    input logic               i_quiesce,
    input logic               i_quiesced,
    input logic [NUM_CTX-1:0] i_ctx_reads,
    input logic               i_m_arvalid,
    input logic               i_m_arready,
    input logic [AXI_IDW-1:0] i_m_arid,
    input logic               i_m_rvalid,
    input logic               i_m_rready,
    input logic [AXI_IDW-1:0] i_m_rid,
    input logic               i_m_rlast,
    input logic               i_beat_valid,
    input logic [  CTX_W-1:0] i_beat_ctx,
    input logic [  TAG_W-1:0] i_beat_tag,
    input logic [  LEN_W-1:0] i_beat_index
);

  localparam int OUT_W = $clog2(AXI_TRACKERS + 1);
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH + 1);

  logic [       CTX_W-1:0] grant_ctx;
  logic                    accept;
  logic                    response;
  logic [     QUEUE_W-1:0] queued_r;
  logic [       CTX_W-1:0] queue_ctx_r    [ QUEUE_DEPTH];
  logic [       TAG_W-1:0] queue_tag_r    [ QUEUE_DEPTH];
  logic [AXI_TRACKERS-1:0] open_r;
  logic [       CTX_W-1:0] id_ctx_r       [AXI_TRACKERS];
  logic [       TAG_W-1:0] id_tag_r       [AXI_TRACKERS];
  logic [       LEN_W-1:0] id_beats_r     [AXI_TRACKERS];
  logic [       OUT_W-1:0] pending_r      [     NUM_CTX];
  logic [       CTX_W-1:0] expected_ctx;
  logic [       TAG_W-1:0] expected_tag;
  logic [       LEN_W-1:0] expected_index;

  assign accept   = i_m_arvalid && i_m_arready;
  assign response = i_m_rvalid && i_m_rready;

  always_comb begin
    grant_ctx = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_grant[c]) begin
        grant_ctx = CTX_W'(c);
      end
    end
  end

  // Granted requests in order, waiting for their address to be accepted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
    end else begin
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        if (i_grant != '0 && (accept ? slot + 1 : slot) == int'(queued_r)) begin
          queue_ctx_r[slot] <= grant_ctx;
          queue_tag_r[slot] <= i_req_tag[grant_ctx];
        end else if (accept && slot + 1 < QUEUE_DEPTH) begin
          queue_ctx_r[slot] <= queue_ctx_r[slot+1];
          queue_tag_r[slot] <= queue_tag_r[slot+1];
        end
      end
      queued_r <= queued_r + QUEUE_W'(i_grant != '0) - QUEUE_W'(accept);
    end
  end

  // Open IDs and the request behind each
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        pending_r[c] <= '0;
      end
    end else begin
      if (response) begin
        id_beats_r[i_m_rid] <= id_beats_r[i_m_rid] + 1'b1;
        if (i_m_rlast) begin
          open_r[i_m_rid] <= 1'b0;
        end
      end
      if (accept) begin
        open_r[i_m_arid]     <= 1'b1;
        id_ctx_r[i_m_arid]   <= queue_ctx_r[0];
        id_tag_r[i_m_arid]   <= queue_tag_r[0];
        id_beats_r[i_m_arid] <= '0;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        pending_r[c] <= pending_r[c] + OUT_W'(i_grant[c]) -
            OUT_W'(response && i_m_rlast && id_ctx_r[i_m_rid] == CTX_W'(c));
      end
    end
  end

  assign expected_ctx   = id_ctx_r[i_m_rid];
  assign expected_tag   = id_tag_r[i_m_rid];
  assign expected_index = id_beats_r[i_m_rid];

  // Interconnect
  m_known_id :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_m_rvalid |-> open_r[i_m_rid]);

  // Properties
  a_id_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !open_r[i_m_arid]);
  a_address_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> queued_r != '0);
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued_r <= QUEUE_W'(2));
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_grant & ~i_req_valid) == '0);
  a_quiesce_no_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_quiesce |-> i_grant == '0);
  a_quiesced_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_quiesced |-> open_r == '0 && queued_r == '0);
  a_beat_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) response |-> ##2 i_beat_valid);
  a_beat_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !response |-> ##2 !i_beat_valid);
  a_beat_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) response |-> ##2 i_beat_ctx == $past(
      expected_ctx, 2
  ) && i_beat_tag == $past(
      expected_tag, 2
  ) && i_beat_index == $past(
      expected_index, 2
  ));

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    a_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_grant[c] |-> pending_r[c] < OUT_W'(i_axi_limit[c]));
    a_reads_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r[c] != '0 |-> i_ctx_reads[c]);
  end

endmodule
