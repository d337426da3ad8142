// jmd_axi_rd against a random interconnect, checked by axi_sva
module tb_formal_axi
  import jmd_pkg::*;
#(
    parameter int TAG_W = 2
) (
    input  logic i_clk,
    output int   o_at_limit,
    output int   o_quiesced,
    output int   o_interleaved
);

  localparam int BEAT_ADDR_W = AXI_AW - 4;
  localparam int LEN_W = 8;
  localparam int LIMIT_W = 4;
  localparam int OUT_W = $clog2(AXI_TRACKERS + 1);

  logic                    rst_n;
  logic [     NUM_CTX-1:0] req_valid;
  logic [ BEAT_ADDR_W-1:0] req_addr     [     NUM_CTX];
  logic [       LEN_W-1:0] req_len      [     NUM_CTX];
  logic [       TAG_W-1:0] req_tag      [     NUM_CTX];
  logic [     NUM_CTX-1:0] grant;
  logic [     LIMIT_W-1:0] axi_limit    [     NUM_CTX];
  logic                    quiesce;
  logic                    quiesced;
  logic [     NUM_CTX-1:0] ctx_flush;
  logic [     NUM_CTX-1:0] ctx_reads;
  logic                    arvalid;
  logic                    arready;
  logic [      AXI_AW-1:0] araddr;
  logic [     AXI_IDW-1:0] arid;
  logic [       LEN_W-1:0] arlen;
  logic [             2:0] arsize;
  logic [             1:0] arburst;
  logic                    rvalid;
  logic                    rready;
  logic [      AXI_DW-1:0] rdata;
  logic [     AXI_IDW-1:0] rid;
  logic [             1:0] rresp;
  logic                    rlast;
  logic                    beat_valid;
  logic [       CTX_W-1:0] beat_ctx;
  logic [       TAG_W-1:0] beat_tag;
  logic [       LEN_W-1:0] beat_index;
  logic [      AXI_DW-1:0] beat_data;
  logic                    beat_error;
  logic                    beat_drop;
  logic [AXI_TRACKERS-1:0] open_r;
  logic [       LEN_W-1:0] left_r       [AXI_TRACKERS];
  logic [     AXI_IDW-1:0] last_rid_r;
  int                      quiesce_left;
  logic                    pick_r;
  logic [     AXI_IDW-1:0] start_r;

  logic                    unused;

  assign unused = ^{araddr, arsize, arburst, beat_data, beat_error, beat_drop};

  tb_formal_reset u_reset (
      .i_clk  (i_clk),
      .o_rst_n(rst_n)
  );

  jmd_axi_rd #(
      .TAG_W(TAG_W)
  ) u_axi (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_req_valid (req_valid),
      .i_req_addr  (req_addr),
      .i_req_len   (req_len),
      .i_req_tag   (req_tag),
      .o_req_grant (grant),
      .i_axi_limit (axi_limit),
      .i_quiesce   (quiesce),
      .o_quiesced  (quiesced),
      .i_ctx_flush (ctx_flush),
      .o_ctx_reads (ctx_reads),
      .o_m_arvalid (arvalid),
      .i_m_arready (arready),
      .o_m_araddr  (araddr),
      .o_m_arid    (arid),
      .o_m_arlen   (arlen),
      .o_m_arsize  (arsize),
      .o_m_arburst (arburst),
      .i_m_rvalid  (rvalid),
      .o_m_rready  (rready),
      .i_m_rdata   (rdata),
      .i_m_rid     (rid),
      .i_m_rresp   (rresp),
      .i_m_rlast   (rlast),
      .o_beat_valid(beat_valid),
      .o_beat_ctx  (beat_ctx),
      .o_beat_tag  (beat_tag),
      .o_beat_index(beat_index),
      .o_beat_data (beat_data),
      .o_beat_error(beat_error),
      .o_beat_drop (beat_drop)
  );

  axi_sva #(
      .TAG_W(TAG_W)
  ) u_sva (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_req_valid (req_valid),
      .i_req_tag   (req_tag),
      .i_grant     (grant),
      .i_axi_limit (axi_limit),
      .i_quiesce   (quiesce),
      .i_quiesced  (quiesced),
      .i_ctx_reads (ctx_reads),
      .i_m_arvalid (arvalid),
      .i_m_arready (arready),
      .i_m_arid    (arid),
      .i_m_rvalid  (rvalid),
      .i_m_rready  (rready),
      .i_m_rid     (rid),
      .i_m_rlast   (rlast),
      .i_beat_valid(beat_valid),
      .i_beat_ctx  (beat_ctx),
      .i_beat_tag  (beat_tag),
      .i_beat_index(beat_index)
  );

  // Requests
  // A context keeps its request up until it is granted, and its bursts stay
  // inside one 4 KB page.
  initial begin
    req_valid = '0;
    quiesce = 1'b0;
    quiesce_left = 0;
    ctx_flush = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      req_addr[c]  = '0;
      req_len[c]   = '0;
      req_tag[c]   = '0;
      axi_limit[c] = 4'd2;
    end
  end

  always @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!req_valid[c] || grant[c]) begin
        req_valid[c] <= $urandom_range(2) == 0;
        req_len[c]   <= LEN_W'($urandom_range(3));
        req_addr[c]  <= {(BEAT_ADDR_W - 8)'($urandom), 8'($urandom_range(252))};
        req_tag[c]   <= TAG_W'($urandom);
      end
      if ($urandom_range(255) == 0) begin
        axi_limit[c] <= LIMIT_W'(1 + $urandom_range(7));
      end
      ctx_flush[c] <= $urandom_range(511) == 0;
    end

    if (quiesce_left > 0) begin
      quiesce_left <= quiesce_left - 1;
    end else if ($urandom_range(299) == 0) begin
      quiesce_left <= 20 + $urandom_range(80);
    end
    quiesce <= quiesce_left > 1;
  end

  // Interconnect
  // Read data returns for any open ID in any order, so bursts interleave.
  always_comb begin
    rvalid = 1'b0;
    rid = '0;
    for (int step = 0; step < AXI_TRACKERS; step++) begin
      if (!rvalid && open_r[start_r+AXI_IDW'(step)]) begin
        rvalid = 1'b1;
        rid = start_r + AXI_IDW'(step);
      end
    end
    rvalid = rvalid && rst_n && pick_r;
    rlast  = left_r[rid] == '0;
  end

  always @(posedge i_clk) begin
    arready <= $urandom_range(3) != 0;
    pick_r  <= $urandom_range(2) != 0;
    start_r <= AXI_IDW'($urandom_range(AXI_TRACKERS - 1));
    rdata   <= {4{$urandom}};
    rresp   <= ($urandom_range(63) == 0) ? 2'b10 : 2'b00;
    if (!rst_n) begin
      open_r <= '0;
    end else begin
      if (rvalid) begin
        left_r[rid] <= left_r[rid] - 1'b1;
        if (rlast) begin
          open_r[rid] <= 1'b0;
        end
      end
      if (arvalid && arready) begin
        open_r[arid] <= 1'b1;
        left_r[arid] <= arlen;
      end
    end
  end

  initial begin
    o_at_limit    = 0;
    o_quiesced    = 0;
    o_interleaved = 0;
  end

  // Coverage of the checks
  always @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (rst_n && req_valid[c] && u_axi.outstanding_r[c] >= OUT_W'(axi_limit[c])) begin
        o_at_limit <= o_at_limit + 1;
      end
    end
    if (rst_n && quiesced) begin
      o_quiesced <= o_quiesced + 1;
    end
    if (rvalid) begin
      last_rid_r <= rid;
      if (rid != last_rid_r && open_r[last_rid_r]) begin
        o_interleaved <= o_interleaved + 1;
      end
    end
  end

endmodule
