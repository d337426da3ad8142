// Formal harness of jmd_axi_rd
module axi_props
  import jmd_pkg::*;
#(
    parameter  int TAG_W       = 2,
    localparam int BEAT_ADDR_W = AXI_AW - 4,
    localparam int LEN_W       = 8,
    localparam int LIMIT_W     = 4
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [    NUM_CTX-1:0] i_req_valid,
    input logic [BEAT_ADDR_W-1:0] i_req_addr [NUM_CTX],
    input logic [      LEN_W-1:0] i_req_len  [NUM_CTX],
    input logic [      TAG_W-1:0] i_req_tag  [NUM_CTX],
    input logic [    LIMIT_W-1:0] i_axi_limit[NUM_CTX],
    input logic                   i_quiesce,
    input logic [    NUM_CTX-1:0] i_ctx_flush,
    input logic                   i_m_arready,
    input logic                   i_m_rvalid,
    input logic [     AXI_DW-1:0] i_m_rdata,
    input logic [    AXI_IDW-1:0] i_m_rid,
    input logic [            1:0] i_m_rresp,
    input logic                   i_m_rlast
);

  localparam int OUT_W = $clog2(AXI_TRACKERS + 1);
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH + 1);

  logic                    init_r = 1'b1;
  logic [     NUM_CTX-1:0] grant;
  logic                    quiesced;
  logic [     NUM_CTX-1:0] ctx_reads;
  logic                    arvalid;
  logic [      AXI_AW-1:0] araddr;
  logic [     AXI_IDW-1:0] arid;
  logic [       LEN_W-1:0] arlen;
  logic [             2:0] arsize;
  logic [             1:0] arburst;
  logic                    rready;
  logic                    beat_valid;
  logic [       CTX_W-1:0] beat_ctx;
  logic [       TAG_W-1:0] beat_tag;
  logic [       LEN_W-1:0] beat_index;
  logic [      AXI_DW-1:0] beat_data;
  logic                    beat_error;
  logic                    beat_drop;

  // Reference state
  logic [       CTX_W-1:0] grant_ctx;
  logic                    accept;
  logic                    response;
  logic [     QUEUE_W-1:0] queued_r;
  logic [       CTX_W-1:0] queue_ctx_r   [ QUEUE_DEPTH];
  logic [       TAG_W-1:0] queue_tag_r   [ QUEUE_DEPTH];
  logic [AXI_TRACKERS-1:0] open_r;
  logic [       CTX_W-1:0] id_ctx_r      [AXI_TRACKERS];
  logic [       TAG_W-1:0] id_tag_r      [AXI_TRACKERS];
  logic [       LEN_W-1:0] id_beats_r    [AXI_TRACKERS];
  logic [       OUT_W-1:0] pending_r     [     NUM_CTX];
  logic [             1:0] beat_valid_r;
  logic [       CTX_W-1:0] beat_ctx_r    [           2];
  logic [       TAG_W-1:0] beat_tag_r    [           2];
  logic [       LEN_W-1:0] beat_index_r  [           2];

  jmd_axi_rd #(
      .TAG_W(TAG_W)
  ) u_axi (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req_valid (i_req_valid),
      .i_req_addr  (i_req_addr),
      .i_req_len   (i_req_len),
      .i_req_tag   (i_req_tag),
      .o_req_grant (grant),
      .i_axi_limit (i_axi_limit),
      .i_quiesce   (i_quiesce),
      .o_quiesced  (quiesced),
      .i_ctx_flush (i_ctx_flush),
      .o_ctx_reads (ctx_reads),
      .o_m_arvalid (arvalid),
      .i_m_arready (i_m_arready),
      .o_m_araddr  (araddr),
      .o_m_arid    (arid),
      .o_m_arlen   (arlen),
      .o_m_arsize  (arsize),
      .o_m_arburst (arburst),
      .i_m_rvalid  (i_m_rvalid),
      .o_m_rready  (rready),
      .i_m_rdata   (i_m_rdata),
      .i_m_rid     (i_m_rid),
      .i_m_rresp   (i_m_rresp),
      .i_m_rlast   (i_m_rlast),
      .o_beat_valid(beat_valid),
      .o_beat_ctx  (beat_ctx),
      .o_beat_tag  (beat_tag),
      .o_beat_index(beat_index),
      .o_beat_data (beat_data),
      .o_beat_error(beat_error),
      .o_beat_drop (beat_drop)
  );

  // Reset in the first cycle
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Interconnect
  // Read data comes back only on an ID whose address was accepted and whose
  // last beat has not been seen yet. Bursts of different IDs may interleave.
  always_comb begin
    if (i_rst_n) begin
      m_known_id : assume (!i_m_rvalid || open_r[i_m_rid]);
    end
  end

  assign accept   = arvalid && i_m_arready;
  assign response = i_m_rvalid && rready;

  always_comb begin
    grant_ctx = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (grant[c]) begin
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
        if (grant != '0 && (accept ? slot + 1 : slot) == int'(queued_r)) begin
          queue_ctx_r[slot] <= grant_ctx;
          queue_tag_r[slot] <= i_req_tag[grant_ctx];
        end else if (accept && slot + 1 < QUEUE_DEPTH) begin
          queue_ctx_r[slot] <= queue_ctx_r[slot+1];
          queue_tag_r[slot] <= queue_tag_r[slot+1];
        end
      end
      queued_r <= queued_r + QUEUE_W'(grant != '0) - QUEUE_W'(accept);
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
        open_r[arid]     <= 1'b1;
        id_ctx_r[arid]   <= queue_ctx_r[0];
        id_tag_r[arid]   <= queue_tag_r[0];
        id_beats_r[arid] <= '0;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        pending_r[c] <= pending_r[c] + OUT_W'(grant[c]) -
            OUT_W'(response && i_m_rlast && id_ctx_r[i_m_rid] == CTX_W'(c));
      end
    end
  end

  // Beats expected at the output two cycles after the interconnect
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= '0;
    end else begin
      beat_valid_r <= {beat_valid_r[0], response};
    end
    beat_ctx_r[0]   <= id_ctx_r[i_m_rid];
    beat_tag_r[0]   <= id_tag_r[i_m_rid];
    beat_index_r[0] <= id_beats_r[i_m_rid];
    beat_ctx_r[1]   <= beat_ctx_r[0];
    beat_tag_r[1]   <= beat_tag_r[0];
    beat_index_r[1] <= beat_index_r[0];
  end

  // Induction helpers
  // Every busy tracker is in exactly one place: its address waits in the AR
  // queue, its ID is open on the interconnect, or its last beat sits in the
  // read data register. The unit's count of a context differs from ours only
  // by that last beat, and it never exceeds the trackers the context holds.
  localparam int AR_W = AXI_IDW + BEAT_ADDR_W + LEN_W;

  logic [AXI_TRACKERS-1:0] queued_id;
  logic [AXI_TRACKERS-1:0] closing_id;
  logic [     AXI_IDW-1:0] queue_id   [2];
  logic [        AR_W-1:0] queue_word;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      queue_word  = u_axi.u_ar_queue.g_flops.mem_r[u_axi.u_ar_queue.rd_ptr_r^1'(k)];
      queue_id[k] = queue_word[AR_W-1-:AXI_IDW];
    end
    for (int t = 0; t < AXI_TRACKERS; t++) begin
      queued_id[t] = (queued_r > 0 && queue_id[0] == AXI_IDW'(t)) ||
          (queued_r > 1 && queue_id[1] == AXI_IDW'(t));
      closing_id[t] = u_axi.r_valid_r && u_axi.r_last_r && u_axi.r_id_r == AXI_IDW'(t);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      h_queue_count : assert (u_axi.u_ar_queue.count_r == 2'(queued_r));
      h_queue_pointers :
      assert (u_axi.u_ar_queue.wr_ptr_r == (u_axi.u_ar_queue.rd_ptr_r ^ queued_r[0]));
      h_queue_distinct : assert (queued_r < 2 || queue_id[0] != queue_id[1]);
      h_read_open : assert (!u_axi.r_valid_r || u_axi.r_last_r || open_r[u_axi.r_id_r]);
      h_read_expected : assert (beat_valid_r[0] == u_axi.r_valid_r);
      h_read_fields :
      assert (!u_axi.r_valid_r ||
          (beat_ctx_r[0] == u_axi.trk_ctx_r[u_axi.r_id_r] &&
          beat_tag_r[0] == u_axi.trk_tag_r[u_axi.r_id_r] &&
          beat_index_r[0] == u_axi.trk_index_r[u_axi.r_id_r]));
    end
  end

  for (genvar t = 0; t < AXI_TRACKERS; t++) begin : g_tracker
    always_comb begin
      if (i_rst_n) begin
        h_busy : assert (u_axi.trk_busy_r[t] == (queued_id[t] || open_r[t] || closing_id[t]));
        h_one_place :
        assert (!(queued_id[t] && open_r[t]) && !(queued_id[t] && closing_id[t]) &&
            !(open_r[t] && closing_id[t]));
        h_open_fields :
        assert (!(open_r[t] || closing_id[t]) ||
            (u_axi.trk_ctx_r[t] == id_ctx_r[t] && u_axi.trk_tag_r[t] == id_tag_r[t] &&
            id_beats_r[t] == u_axi.trk_index_r[t] +
            LEN_W'(u_axi.r_valid_r && u_axi.r_id_r == AXI_IDW'(t))));
      end
    end

    for (genvar k = 0; k < 2; k++) begin : g_slot
      always_comb begin
        if (i_rst_n) begin
          h_queued_fields :
          assert (!(k < int'(queued_r) && queue_id[k] == AXI_IDW'(t)) ||
              (u_axi.trk_ctx_r[t] == queue_ctx_r[k] && u_axi.trk_tag_r[t] == queue_tag_r[k] &&
              u_axi.trk_index_r[t] == '0));
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_count
    logic             closing;
    logic [OUT_W-1:0] busy_count;

    assign closing = u_axi.r_valid_r && u_axi.r_last_r &&
        u_axi.trk_ctx_r[u_axi.r_id_r] == CTX_W'(c);

    always_comb begin
      busy_count = '0;
      for (int t = 0; t < AXI_TRACKERS; t++) begin
        busy_count = busy_count + OUT_W'(u_axi.trk_busy_r[t] && u_axi.trk_ctx_r[t] == CTX_W'(c));
      end
    end

    always_comb begin
      if (i_rst_n) begin
        h_outstanding : assert (u_axi.outstanding_r[c] == busy_count);
        h_pending : assert (u_axi.outstanding_r[c] == pending_r[c] + OUT_W'(closing));
      end
    end
  end

  // Properties
  always_comb begin
    if (i_rst_n) begin
      p_id_unique : assert (!accept || !open_r[arid]);
      p_address_granted : assert (!accept || queued_r != '0);
      p_queue_bound : assert (int'(queued_r) <= 2);
      p_grant_onehot : assert ((grant & (grant - 1'b1)) == '0);
      p_grant_requested : assert ((grant & ~i_req_valid) == '0);
      p_quiesce_no_grant : assert (!i_quiesce || grant == '0);
      p_quiesced_idle : assert (!quiesced || (open_r == '0 && queued_r == '0));
      p_beat_once : assert (!beat_valid_r[1] || beat_valid);
      p_beat_only : assert (!beat_valid || beat_valid_r[1]);
      p_beat_request :
      assert (!beat_valid || (beat_ctx == beat_ctx_r[1] &&
          beat_tag == beat_tag_r[1] && beat_index == beat_index_r[1]));
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    always_comb begin
      if (i_rst_n) begin
        p_limit : assert (!grant[c] || pending_r[c] < OUT_W'(i_axi_limit[c]));
        p_reads_busy : assert (pending_r[c] == '0 || ctx_reads[c]);
      end
    end
  end

endmodule
