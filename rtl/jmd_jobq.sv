// Job queue: descriptor rings and channel-block fetch for every context.
//
// Each context (jmd_jobq_ctx) keeps up to two descriptors ahead and offers one
// read request at a time to the shared AXI4 read master (jmd_axi_rd). Channel
// blocks land in one buffer RAM with HBUF_BEATS beats per context, which
// jmd_sqrd reads with two cycles of latency after it is handed the job. Faults
// are collected per context and reported one context per cycle.
module jmd_jobq
  import jmd_pkg::*;
#(
    localparam int RING_IDX_W  = 16,
    localparam int LIMIT_W     = 4,
    localparam int FAULT_W     = 4,
    localparam int HBUF_BEAT_W = 6
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // AXI4 read master
    output logic                         o_m_arvalid,
    input  logic                         i_m_arready,
    output logic       [     AXI_AW-1:0] o_m_araddr,
    output logic       [    AXI_IDW-1:0] o_m_arid,
    output logic       [            7:0] o_m_arlen,
    output logic       [            2:0] o_m_arsize,
    output logic       [            1:0] o_m_arburst,
    input  logic                         i_m_rvalid,
    output logic                         o_m_rready,
    input  logic       [     AXI_DW-1:0] i_m_rdata,
    input  logic       [    AXI_IDW-1:0] i_m_rid,
    input  logic       [            1:0] i_m_rresp,
    input  logic                         i_m_rlast,
    // ring and configuration from jmd_csr
    input  logic       [     AXI_AW-1:0] i_ring_base        [NUM_CTX],
    input  logic       [            3:0] i_ring_size        [NUM_CTX],
    input  logic       [ RING_IDX_W-1:0] i_ring_prod        [NUM_CTX],
    output logic       [ RING_IDX_W-1:0] o_ring_cons        [NUM_CTX],
    input  logic       [    LIMIT_W-1:0] i_axi_limit        [NUM_CTX],
    input  logic                         i_quiesce,
    output logic                         o_quiesced,
    input  mode_t                        i_cfg_active       [NUM_CTX],
    input  mode_t                        i_cfg_pending      [NUM_CTX],
    input  logic       [    NUM_CTX-1:0] i_cfg_pending_valid,
    input  logic       [ RING_IDX_W-1:0] i_cfg_pending_idx  [NUM_CTX],
    output logic       [    NUM_CTX-1:0] o_cfg_apply,
    // jobs
    output logic       [    NUM_CTX-1:0] o_job_valid,
    output qr_job_t                      o_job              [NUM_CTX],
    output logic       [  BLK_LEN_W-1:0] o_job_len          [NUM_CTX],
    input  logic                         i_qr_grant,
    input  logic       [      CTX_W-1:0] i_qr_grant_ctx,
    output logic                         o_job_start,
    output qr_job_t                      o_job_start_job,
    // channel buffer read by jmd_sqrd
    input  logic                         i_hbuf_rd,
    input  logic       [      CTX_W-1:0] i_hbuf_rd_ctx,
    input  logic       [HBUF_BEAT_W-1:0] i_hbuf_rd_beat,
    output logic       [     AXI_DW-1:0] o_hbuf_rd_data,
    input  logic                         i_hbuf_free,
    input  logic       [      CTX_W-1:0] i_hbuf_free_ctx,
    // contexts
    input  ctx_state_e                   i_ctx_state        [NUM_CTX],
    input  logic       [    EPOCH_W-1:0] i_ctx_epoch        [NUM_CTX],
    input  logic       [    NUM_CTX-1:0] i_ctx_flush,
    output logic       [    NUM_CTX-1:0] o_ctx_busy,
    output logic                         o_fault,
    output logic       [      CTX_W-1:0] o_fault_ctx,
    output logic       [    FAULT_W-1:0] o_fault_cause
);

  localparam int BEAT_ADDR_W = AXI_AW - 4;
  localparam int LEN_W = 8;
  localparam int HBUF_DEPTH = NUM_CTX * HBUF_BEATS;
  localparam int RAM_ADDR_W = $clog2(HBUF_DEPTH);
  localparam int TAG_W = RAM_ADDR_W + 2;
  localparam int TAG_DESC = TAG_W - 1;
  localparam int TAG_SLOT = TAG_W - 2;

  // Descriptor fields
  localparam int DESC_ADDR_LSB = 0;
  localparam int DESC_RSVD0_LSB = 40;
  localparam int DESC_LEN_LSB = 64;
  localparam int DESC_APRI = 80;
  localparam int DESC_RSVD1_LSB = 81;

  // Requests
  logic    [    NUM_CTX-1:0] req_valid;
  logic    [BEAT_ADDR_W-1:0] req_addr        [NUM_CTX];
  logic    [      LEN_W-1:0] req_len         [NUM_CTX];
  logic    [    NUM_CTX-1:0] req_desc;
  logic    [    NUM_CTX-1:0] req_slot;
  logic    [ RAM_ADDR_W-1:0] req_ram_addr    [NUM_CTX];
  logic    [      TAG_W-1:0] req_tag         [NUM_CTX];
  logic    [    NUM_CTX-1:0] req_grant;
  logic    [    NUM_CTX-1:0] ctx_reads;

  // Read data
  logic                      beat_valid;
  logic    [      CTX_W-1:0] beat_ctx;
  logic    [      TAG_W-1:0] beat_tag;
  logic    [      LEN_W-1:0] beat_index;
  logic    [     AXI_DW-1:0] beat_data;
  logic                      beat_error;
  logic                      beat_drop;
  logic                      beat_desc;
  logic                      beat_slot;
  logic    [BEAT_ADDR_W-1:0] desc_addr;
  logic    [  BLK_LEN_W-1:0] desc_len;
  logic                      desc_apri;
  logic                      desc_bad;
  logic                      hbuf_we;
  logic    [ RAM_ADDR_W-1:0] hbuf_waddr;

  // Jobs and faults
  logic    [    NUM_CTX-1:0] job_full;
  logic    [    NUM_CTX-1:0] ctx_hold;
  logic    [    NUM_CTX-1:0] desc_unchecked;
  logic    [    FAULT_W-1:0] fault_set       [NUM_CTX];
  logic    [    FAULT_W-1:0] fault_pending_r [NUM_CTX];
  logic                      fault_any;
  logic    [      CTX_W-1:0] fault_pick;
  logic                      fault_r;
  logic    [      CTX_W-1:0] fault_ctx_r;
  logic    [    FAULT_W-1:0] fault_cause_r;
  logic                      job_start_r;
  qr_job_t                   job_start_job_r;

  // Buffer read
  logic                      hbuf_re_r;
  logic    [ RAM_ADDR_W-1:0] hbuf_raddr_r;

  // Read master
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      req_tag[c] = {req_desc[c], req_slot[c], req_ram_addr[c]};
    end
  end

  jmd_axi_rd #(
      .TAG_W(TAG_W)
  ) u_axi_rd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req_valid (req_valid),
      .i_req_addr  (req_addr),
      .i_req_len   (req_len),
      .i_req_tag   (req_tag),
      .o_req_grant (req_grant),
      .i_axi_limit (i_axi_limit),
      .i_quiesce   (i_quiesce),
      .o_quiesced  (o_quiesced),
      .i_ctx_flush (i_ctx_flush),
      .o_ctx_reads (ctx_reads),
      .o_m_arvalid (o_m_arvalid),
      .i_m_arready (i_m_arready),
      .o_m_araddr  (o_m_araddr),
      .o_m_arid    (o_m_arid),
      .o_m_arlen   (o_m_arlen),
      .o_m_arsize  (o_m_arsize),
      .o_m_arburst (o_m_arburst),
      .i_m_rvalid  (i_m_rvalid),
      .o_m_rready  (o_m_rready),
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

  // Descriptor decode
  assign beat_desc = beat_tag[TAG_DESC];
  assign beat_slot = beat_tag[TAG_SLOT];
  assign desc_addr = beat_data[DESC_RSVD0_LSB-1:DESC_ADDR_LSB+4];
  assign desc_len = beat_data[DESC_APRI-1:DESC_LEN_LSB];
  assign desc_apri = beat_data[DESC_APRI];
  assign desc_bad = beat_data[DESC_ADDR_LSB+3:DESC_ADDR_LSB] != '0 ||
      beat_data[DESC_LEN_LSB-1:DESC_RSVD0_LSB] != '0 || desc_len == '0 ||
      beat_data[AXI_DW-1:DESC_RSVD1_LSB] != '0;

  // Contexts
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    jmd_jobq_ctx #(
        .CTX       (c),
        .RAM_ADDR_W(RAM_ADDR_W)
    ) u_ctx (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_ring_base        (i_ring_base[c][AXI_AW-1:4]),
        .i_ring_size        (i_ring_size[c]),
        .i_ring_prod        (i_ring_prod[c]),
        .o_ring_cons        (o_ring_cons[c]),
        .i_cfg_active       (i_cfg_active[c]),
        .i_cfg_pending      (i_cfg_pending[c]),
        .i_cfg_pending_valid(i_cfg_pending_valid[c]),
        .i_cfg_pending_idx  (i_cfg_pending_idx[c]),
        .o_cfg_apply        (o_cfg_apply[c]),
        .i_state            (i_ctx_state[c]),
        .i_epoch            (i_ctx_epoch[c]),
        .i_flush            (i_ctx_flush[c]),
        .o_req_valid        (req_valid[c]),
        .o_req_addr         (req_addr[c]),
        .o_req_len          (req_len[c]),
        .o_req_desc         (req_desc[c]),
        .o_req_slot         (req_slot[c]),
        .o_req_ram_addr     (req_ram_addr[c]),
        .i_req_grant        (req_grant[c]),
        .i_beat_valid       (beat_valid && beat_ctx == CTX_W'(c)),
        .i_beat_desc        (beat_desc),
        .i_beat_slot        (beat_slot),
        .i_beat_error       (beat_error),
        .i_beat_drop        (beat_drop),
        .i_desc_addr        (desc_addr),
        .i_desc_len         (desc_len),
        .i_desc_apri        (desc_apri),
        .i_desc_bad         (desc_bad),
        .o_job_valid        (o_job_valid[c]),
        .o_job_full         (job_full[c]),
        .o_job              (o_job[c]),
        .o_job_len          (o_job_len[c]),
        .i_job_grant        (i_qr_grant && i_qr_grant_ctx == CTX_W'(c)),
        .i_hbuf_free        (i_hbuf_free && i_hbuf_free_ctx == CTX_W'(c)),
        .o_hold             (ctx_hold[c]),
        .o_desc_unchecked   (desc_unchecked[c]),
        .o_fault_set        (fault_set[c])
    );

    // The ring base is a multiple of 16
    logic unused_ring_base_low;

    assign unused_ring_base_low = ^i_ring_base[c][3:0];
    assign o_ctx_busy[c] = ctx_reads[c] || ctx_hold[c] || desc_unchecked[c] ||
        (beat_valid && beat_ctx == CTX_W'(c));
  end

  // Channel buffer
  assign hbuf_we = beat_valid && !beat_desc && !beat_drop && !beat_error;
  assign hbuf_waddr = beat_tag[RAM_ADDR_W-1:0] + RAM_ADDR_W'(beat_index);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hbuf_re_r <= 1'b0;
    end else begin
      hbuf_re_r <= i_hbuf_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hbuf_rd) begin
      hbuf_raddr_r <= RAM_ADDR_W'(i_hbuf_rd_ctx) * RAM_ADDR_W'(HBUF_BEATS) +
          RAM_ADDR_W'(i_hbuf_rd_beat);
    end
  end

  jmd_ram_1r1w #(
      .DEPTH(HBUF_DEPTH),
      .WIDTH(AXI_DW)
  ) u_hbuf (
      .i_clk  (i_clk),
      .i_we   (hbuf_we),
      .i_waddr(hbuf_waddr),
      .i_wdata(beat_data),
      .i_re   (hbuf_re_r),
      .i_raddr(hbuf_raddr_r),
      .o_rdata(o_hbuf_rd_data)
  );

  // Job start, the cycle after the grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_start_r <= 1'b0;
    end else begin
      job_start_r <= i_qr_grant && job_full[i_qr_grant_ctx];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_qr_grant) begin
      job_start_job_r <= o_job[i_qr_grant_ctx];
    end
  end

  assign o_job_start = job_start_r;
  assign o_job_start_job = job_start_job_r;

  // Fault report
  // Causes collect per context until reported, lowest context first. A context
  // being reset drops its causes, because the reset wins over the fault.
  always_comb begin
    fault_any  = 1'b0;
    fault_pick = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (fault_pending_r[c] != '0) begin
        fault_any  = 1'b1;
        fault_pick = CTX_W'(c);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        fault_pending_r[c] <= '0;
      end
      fault_r <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (i_ctx_flush[c] || i_ctx_state[c] == CTX_RESETTING) begin
          fault_pending_r[c] <= '0;
        end else if (fault_any && fault_pick == CTX_W'(c)) begin
          fault_pending_r[c] <= fault_set[c];
        end else begin
          fault_pending_r[c] <= fault_pending_r[c] | fault_set[c];
        end
      end
      fault_r <= fault_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fault_any) begin
      fault_ctx_r   <= fault_pick;
      fault_cause_r <= fault_pending_r[fault_pick];
    end
  end

  assign o_fault = fault_r;
  assign o_fault_ctx = fault_ctx_r;
  assign o_fault_cause = fault_cause_r;

`ifndef SYNTHESIS
  a_hbuf_write_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hbuf_we |-> beat_index < LEN_W'(HBUF_BEATS));
  a_hbuf_rd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hbuf_rd |-> i_hbuf_rd_beat < HBUF_BEAT_W'(HBUF_BEATS));
  a_fault_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fault |-> o_fault_cause != '0);
`endif

endmodule
