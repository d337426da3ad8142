// Register file: global control, per-context configuration, events and statistics.
//
// Writes arrive from jmd_csr_axil one at a time and take effect at the end of
// the cycle they are presented. CFG and CFG_CLAMP are a shadow that CFG_COMMIT
// checks and then applies at once, makes pending for descriptor RING_PROD, or
// rejects with an event. A pending configuration comes into force when jmd_jobq
// reads that descriptor (i_cfg_apply). An EGR_RSV write is checked against the
// pool and against the reserve that the configurations in force and pending
// need, and a RATE write against the committed-rate bound. Both are rejected
// with an event as well.
module jmd_csr
  import jmd_pkg::*;
#(
    localparam int RING_IDX_W  = 16,
    localparam int LIMIT_W     = 4,
    localparam int FAULT_W     = 5,
    localparam int STATS       = 7,
    localparam int STAT_W      = 32,
    localparam int STAT_IDX_W  = $clog2(STATS),
    localparam int STRB_W      = AXIL_DW / 8,
    localparam int RESP_W      = 2,
    localparam int RING_SIZE_W = 4,
    localparam int PAGES_W     = 8
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // AXI4-Lite
    input  logic                         i_s_awvalid,
    output logic                         o_s_awready,
    input  logic       [    AXIL_AW-1:0] i_s_awaddr,
    input  logic                         i_s_wvalid,
    output logic                         o_s_wready,
    input  logic       [    AXIL_DW-1:0] i_s_wdata,
    input  logic       [     STRB_W-1:0] i_s_wstrb,
    output logic                         o_s_bvalid,
    input  logic                         i_s_bready,
    output logic       [     RESP_W-1:0] o_s_bresp,
    input  logic                         i_s_arvalid,
    output logic                         o_s_arready,
    input  logic       [    AXIL_AW-1:0] i_s_araddr,
    output logic                         o_s_rvalid,
    input  logic                         i_s_rready,
    output logic       [    AXIL_DW-1:0] o_s_rdata,
    output logic       [     RESP_W-1:0] o_s_rresp,
    output logic                         o_irq,
    // to jmd_jobq
    output logic       [     AXI_AW-1:0] o_ring_base        [NUM_CTX],
    output logic       [RING_SIZE_W-1:0] o_ring_size        [NUM_CTX],
    output logic       [ RING_IDX_W-1:0] o_ring_prod        [NUM_CTX],
    input  logic       [ RING_IDX_W-1:0] i_ring_cons        [NUM_CTX],
    output logic       [    LIMIT_W-1:0] o_axi_limit        [NUM_CTX],
    output logic                         o_quiesce,
    input  logic                         i_quiesced,
    output mode_t                        o_cfg_active       [NUM_CTX],
    output mode_t                        o_cfg_pending      [NUM_CTX],
    output logic       [    NUM_CTX-1:0] o_cfg_pending_valid,
    output logic       [ RING_IDX_W-1:0] o_cfg_pending_idx  [NUM_CTX],
    input  logic       [    NUM_CTX-1:0] i_cfg_apply,
    // shares and space
    output logic       [   WEIGHT_W-1:0] o_weight           [NUM_CTX],
    output logic       [     RATE_W-1:0] o_rate             [NUM_CTX],
    output logic       [     RATE_W-1:0] o_ceil             [NUM_CTX],
    output logic       [    PAGES_W-1:0] o_smp_ceil         [NUM_CTX],
    output logic       [    PAGES_W-1:0] o_egr_rsv          [NUM_CTX],
    output logic       [    PAGES_W-1:0] o_egr_ceil         [NUM_CTX],
    output logic       [    PAGES_W-1:0] o_apr_ceil         [NUM_CTX],
    input  logic       [    PAGES_W-1:0] i_apr_free_pages,
    // contexts
    output logic       [    NUM_CTX-1:0] o_cmd_enable,
    output logic       [    NUM_CTX-1:0] o_cmd_drain,
    output logic       [    NUM_CTX-1:0] o_cmd_reset,
    input  ctx_state_e                   i_ctx_state        [NUM_CTX],
    input  logic       [    EPOCH_W-1:0] i_ctx_epoch        [NUM_CTX],
    input  logic       [    NUM_CTX-1:0] i_ctx_flush,
    input  logic       [    FAULT_W-1:0] i_fault_cause      [NUM_CTX],
    input  logic       [    NUM_CTX-1:0] i_evt_fault,
    input  logic       [    NUM_CTX-1:0] i_evt_reset_done,
    input  logic       [    NUM_CTX-1:0] i_evt_drain_done,
    input  logic       [     STAT_W-1:0] i_stat             [NUM_CTX][STATS],
    output logic       [    NUM_CTX-1:0] o_stat_clr
);

  // Address map
  localparam int WORD_W = 5;
  localparam int GLOBAL_WORD_W = 6;
  localparam int BLOCK_LSB = 7;
  localparam int BLOCK_W = AXIL_AW - BLOCK_LSB;
  localparam logic [BLOCK_W-1:0] FIRST_CTX_BLOCK = BLOCK_W'(2);

  localparam logic [GLOBAL_WORD_W-1:0] G_ID = 6'h00;
  localparam logic [GLOBAL_WORD_W-1:0] G_CAPS = 6'h01;
  localparam logic [GLOBAL_WORD_W-1:0] G_CTRL = 6'h02;
  localparam logic [GLOBAL_WORD_W-1:0] G_STATUS = 6'h03;
  localparam logic [GLOBAL_WORD_W-1:0] G_IRQ_STATUS = 6'h04;
  localparam logic [GLOBAL_WORD_W-1:0] G_POOLS = 6'h05;

  localparam logic [WORD_W-1:0] R_CFG = 5'h00;
  localparam logic [WORD_W-1:0] R_CFG_CLAMP = 5'h01;
  localparam logic [WORD_W-1:0] R_CFG_COMMIT = 5'h02;
  localparam logic [WORD_W-1:0] R_CFG_STATUS = 5'h03;
  localparam logic [WORD_W-1:0] R_CFG_ACTIVE = 5'h04;
  localparam logic [WORD_W-1:0] R_CFG_ACT_CLMP = 5'h05;
  localparam logic [WORD_W-1:0] R_WEIGHT = 5'h06;
  localparam logic [WORD_W-1:0] R_RATE = 5'h07;
  localparam logic [WORD_W-1:0] R_SMP_CEIL = 5'h08;
  localparam logic [WORD_W-1:0] R_EGR_RSV = 5'h09;
  localparam logic [WORD_W-1:0] R_RING_BASE_LO = 5'h0A;
  localparam logic [WORD_W-1:0] R_RING_BASE_HI = 5'h0B;
  localparam logic [WORD_W-1:0] R_RING_SIZE = 5'h0C;
  localparam logic [WORD_W-1:0] R_RING_PROD = 5'h0D;
  localparam logic [WORD_W-1:0] R_RING_CONS = 5'h0E;
  localparam logic [WORD_W-1:0] R_AXI_LIMIT = 5'h0F;
  localparam logic [WORD_W-1:0] R_CTX_CMD = 5'h10;
  localparam logic [WORD_W-1:0] R_CTX_STATE = 5'h11;
  localparam logic [WORD_W-1:0] R_FAULT = 5'h12;
  localparam logic [WORD_W-1:0] R_EVENT = 5'h13;
  localparam logic [WORD_W-1:0] R_EVENT_EN = 5'h14;
  localparam logic [WORD_W-1:0] R_STAT_VEC = 5'h15;
  localparam logic [WORD_W-1:0] R_STAT_QR = 5'h19;
  localparam logic [WORD_W-1:0] R_STAT_CLR = 5'h1A;
  localparam logic [WORD_W-1:0] R_APR_CEIL = 5'h1B;
  localparam logic [WORD_W-1:0] R_STAT_APR_DROP = 5'h1C;
  localparam logic [WORD_W-1:0] R_STAT_APR_LEN = 5'h1D;

  // Values
  localparam logic [AXIL_DW-1:0] ID_VALUE = 32'h4A4D_4401;
  localparam int EVENTS = 7;
  localparam int EVT_FAULT = 0;
  localparam int EVT_RESET_DONE = 1;
  localparam int EVT_DRAIN_DONE = 2;
  localparam int EVT_CFG_ERR = 3;
  localparam int EVT_CFG_BUSY = 4;
  localparam int EVT_RSV_ERR = 5;
  localparam int EVT_RATE_ERR = 6;
  localparam int CMD_ENABLE = 0;
  localparam int CMD_DRAIN = 1;
  localparam int CMD_RESET = 2;
  localparam int RING_SIZE_MIN = 1;
  localparam int RING_SIZE_MAX = 12;
  localparam int AXI_LIMIT_MIN = 1;
  localparam int AXI_LIMIT_MAX = AXI_TRACKERS;
  localparam int NR_MIN = 4;
  localparam int NT_MIN = 2;
  localparam int PAGE_WORDS_LOG2 = 4;
  localparam int GROUP_WORDS_W = 8;
  localparam int SMP_SHARED_PAGES = SMP_PAGES - NUM_CTX * SMP_RSV_PAGES;
  localparam int EGR_RSV_DEFAULT = 3;
  localparam int EGR_SHARED_DEFAULT = EGR_PAGES - NUM_CTX * EGR_RSV_DEFAULT;
  localparam int RSV_SUM_W = $clog2(NUM_CTX * ((1 << PAGES_W) - 1) + 1) + 1;

  // Register fields, named as in sw/jmd_regs.h
  localparam int CAPS_NUM_CTX_LSB = 0;
  localparam int CAPS_NUM_CTX_W = 5;
  localparam int CAPS_NR_MAX_LSB = 8;
  localparam int CAPS_NR_MAX_W = 5;
  localparam int CAPS_NT_MAX_LSB = 16;
  localparam int CAPS_NT_MAX_W = 4;
  localparam int CAPS_K_MAX_LSB = 24;
  localparam int CAPS_K_MAX_W = 5;
  localparam int CAPS_APRI = 31;
  localparam int CTRL_QUIESCE = 0;
  localparam int STATUS_QUIESCED = 0;
  localparam int POOLS_SMP_LSB = 0;
  localparam int POOLS_APR_LSB = 8;
  localparam int POOLS_EGR_LSB = 16;
  localparam int CFG_NR_LSB = 0;
  localparam int CFG_NT_LSB = 8;
  localparam int CFG_MOD_LSB = 12;
  localparam int CFG_K_LSB = 16;
  localparam int CFG_LLR_SCALE_LSB = 24;
  localparam int MOD_W = $bits(mod_e);
  localparam int K_W = $bits(kmode_e);
  localparam int CFG_COMMIT_COMMIT = 0;
  localparam int CFG_STATUS_PENDING = 0;
  localparam int CFG_STATUS_PENDING_IDX_LSB = 16;
  localparam int SMP_CEIL_PAGES_LSB = 0;
  localparam int APR_CEIL_PAGES_LSB = 0;
  localparam int EGR_RSV_RESERVE_LSB = 0;
  localparam int EGR_RSV_CEIL_LSB = 16;
  localparam int RING_BASE_LO_ADDR_LSB = 4;
  localparam int BASE_LO_W = AXIL_DW - RING_BASE_LO_ADDR_LSB;
  localparam int BASE_HI_W = AXI_AW - AXIL_DW;
  localparam int CTX_STATE_STATE_LSB = 0;
  localparam int CTX_STATE_EPOCH_LSB = 8;
  localparam int STATE_W = $bits(ctx_state_e);
  localparam int STAT_CLR_CLEAR = 0;
  localparam int STAT_APR_DROP = 5;
  localparam int STAT_APR_LEN = 6;

  // Reset values
  localparam logic [NR_W-1:0] NR_RESET = 5'd4;
  localparam logic [NT_W-1:0] NT_RESET = 4'd2;
  localparam logic [LLR_SCALE_W-1:0] LLR_SCALE_RESET = 8'd16;
  localparam logic [CLAMP_W-1:0] CLAMP_RESET = 7'd127;
  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = 5'd1;
  localparam logic [RING_SIZE_W-1:0] RING_SIZE_RESET = 4'd4;
  localparam logic [LIMIT_W-1:0] AXI_LIMIT_RESET = 4'd2;
  localparam mode_t MODE_RESET = '{
      nr: NR_RESET,
      nt: NT_RESET,
      mod: MOD_QPSK,
      k: K_4,
      llr_scale: LLR_SCALE_RESET,
      clamp: CLAMP_RESET,
      apri: 1'b0
  };

  // CFG register layout
  function automatic logic [AXIL_DW-1:0] cfg_word(logic [NR_W-1:0] nr, logic [NT_W-1:0] nt,
                                                  mod_e mod, kmode_e k,
                                                  logic [LLR_SCALE_W-1:0] llr_scale);
    logic [AXIL_DW-1:0] word;
    word = '0;
    word[CFG_NR_LSB+:NR_W] = nr;
    word[CFG_NT_LSB+:NT_W] = nt;
    word[CFG_MOD_LSB+:MOD_W] = mod;
    word[CFG_K_LSB+:K_W] = k;
    word[CFG_LLR_SCALE_LSB+:LLR_SCALE_W] = llr_scale;
    return word;
  endfunction

  // Mode ranges
  function automatic logic mode_in_range(logic [NR_W-1:0] nr, logic [NT_W-1:0] nt, mod_e mod,
                                         kmode_e k);
    logic nr_ok;
    logic nt_ok;
    logic mod_ok;
    logic k_ok;
    nr_ok  = nr >= NR_W'(NR_MIN) && nr <= NR_W'(NR_MAX);
    nt_ok  = nt >= NT_W'(NT_MIN) && nt <= NT_W'(NT_MAX) && NR_W'(nt) <= nr;
    mod_ok = mod inside {MOD_QPSK, MOD_QAM16, MOD_QAM64};
    k_ok   = (k == K_4) || (k == K_8 && K_MAX >= 8) || (k == K_16 && K_MAX >= 16);
    return nr_ok && nt_ok && mod_ok && k_ok;
  endfunction

  // Egress reserve that places a 16-vector group at any alignment
  function automatic logic [PAGES_W-1:0] reserve_min(logic [NT_W-1:0] nt, mod_e mod);
    logic [GROUP_WORDS_W-1:0] group_words;
    logic [GROUP_WORDS_W-1:0] pages;
    case (mod)
      MOD_QPSK:  group_words = GROUP_WORDS_W'(nt);
      MOD_QAM16: group_words = GROUP_WORDS_W'(nt) * GROUP_WORDS_W'(2);
      default:   group_words = GROUP_WORDS_W'(nt) * GROUP_WORDS_W'(3);
    endcase
    pages = (group_words + GROUP_WORDS_W'((1 << PAGE_WORDS_LOG2) - 1)) >> PAGE_WORDS_LOG2;
    return PAGES_W'(pages) + PAGES_W'(1);
  endfunction

  // Term of one context in the committed-rate sum, in 1/512 of the slots
  function automatic logic [RATE_SUM_W-1:0] rate_term(logic [RATE_W-1:0] rate);
    return (rate == '0) ? '0 : (RATE_SUM_W'(rate) << 1) + RATE_SUM_W'(RATE_MARGIN_HALVES);
  endfunction

  // Handshake
  logic                    wr_valid;
  logic  [    AXIL_AW-1:0] wr_addr;
  logic  [    AXIL_DW-1:0] wr_data;
  logic  [    AXIL_AW-1:0] rd_addr;
  logic  [    AXIL_DW-1:0] rd_data;

  // Decode
  logic                    wr_global;
  logic                    wr_is_ctx;
  logic  [      CTX_W-1:0] wr_ctx;
  logic  [     WORD_W-1:0] wr_word;
  logic  [    BLOCK_W-1:0] wr_block;
  logic                    rd_global;
  logic                    rd_is_ctx;
  logic  [      CTX_W-1:0] rd_ctx;
  logic  [     WORD_W-1:0] rd_word;
  logic  [    BLOCK_W-1:0] rd_block;

  // Global registers
  logic                    wr_ctrl;
  logic                    quiesce_r;
  logic  [  RSV_SUM_W-1:0] rsv_sum_r;
  logic  [  RSV_SUM_W-1:0] rsv_sum_new;
  logic  [    PAGES_W-1:0] wr_reserve;
  logic                    rsv_fits;
  logic  [    NUM_CTX-1:0] rsv_take;
  logic  [ RATE_SUM_W-1:0] rate_sum_r;
  logic  [ RATE_SUM_W-1:0] rate_sum_new;
  logic  [     RATE_W-1:0] wr_rate;
  logic  [     RATE_W-1:0] wr_ceil;
  logic                    rate_fits;
  logic  [    NUM_CTX-1:0] rate_take;
  logic  [    NUM_CTX-1:0] irq_status;
  logic                    irq_r;

  // Context registers
  mode_t                   shadow_r        [NUM_CTX];
  mode_t                   active_r        [NUM_CTX];
  mode_t                   pending_r       [NUM_CTX];
  logic  [    NUM_CTX-1:0] pending_valid_r;
  logic  [ RING_IDX_W-1:0] pending_idx_r   [NUM_CTX];
  logic  [   WEIGHT_W-1:0] weight_r        [NUM_CTX];
  logic  [     RATE_W-1:0] rate_r          [NUM_CTX];
  logic  [     RATE_W-1:0] ceil_r          [NUM_CTX];
  logic  [    PAGES_W-1:0] smp_ceil_r      [NUM_CTX];
  logic  [    PAGES_W-1:0] egr_rsv_r       [NUM_CTX];
  logic  [    PAGES_W-1:0] egr_ceil_r      [NUM_CTX];
  logic  [    PAGES_W-1:0] apr_ceil_r      [NUM_CTX];
  logic  [  BASE_LO_W-1:0] base_lo_r       [NUM_CTX];
  logic  [  BASE_HI_W-1:0] base_hi_r       [NUM_CTX];
  logic  [RING_SIZE_W-1:0] ring_size_r     [NUM_CTX];
  logic  [ RING_IDX_W-1:0] ring_prod_r     [NUM_CTX];
  logic  [    LIMIT_W-1:0] axi_limit_r     [NUM_CTX];
  logic  [     EVENTS-1:0] event_r         [NUM_CTX];
  logic  [     EVENTS-1:0] event_en_r      [NUM_CTX];
  logic  [     EVENTS-1:0] event_nxt       [NUM_CTX];
  logic  [     EVENTS-1:0] event_en_nxt    [NUM_CTX];
  logic  [    NUM_CTX-1:0] done;
  logic  [ RING_IDX_W-1:0] ring_prod       [NUM_CTX];
  logic  [ RING_IDX_W-1:0] ring_cons       [NUM_CTX];
  logic  [    NUM_CTX-1:0] pending_valid;

  jmd_csr_axil u_axil (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_s_awvalid(i_s_awvalid),
      .o_s_awready(o_s_awready),
      .i_s_awaddr (i_s_awaddr),
      .i_s_wvalid (i_s_wvalid),
      .o_s_wready (o_s_wready),
      .i_s_wdata  (i_s_wdata),
      .i_s_wstrb  (i_s_wstrb),
      .o_s_bvalid (o_s_bvalid),
      .i_s_bready (i_s_bready),
      .o_s_bresp  (o_s_bresp),
      .i_s_arvalid(i_s_arvalid),
      .o_s_arready(o_s_arready),
      .i_s_araddr (i_s_araddr),
      .o_s_rvalid (o_s_rvalid),
      .i_s_rready (i_s_rready),
      .o_s_rdata  (o_s_rdata),
      .o_s_rresp  (o_s_rresp),
      .o_wr_valid (wr_valid),
      .o_wr_addr  (wr_addr),
      .o_wr_data  (wr_data),
      .o_rd_addr  (rd_addr),
      .i_rd_data  (rd_data)
  );

  // Address decode
  // Registers are whole words, so the byte offset is not decoded
  logic unused_byte_offset;

  assign unused_byte_offset = ^{wr_addr[1:0], rd_addr[1:0]};

  // Registers change at the completion of a drain or reset, not at its flush
  logic unused_flush;

  assign unused_flush = ^i_ctx_flush;
  assign wr_block = wr_addr[AXIL_AW-1:BLOCK_LSB];
  assign wr_word = wr_addr[BLOCK_LSB-1:2];
  assign wr_global = wr_block < FIRST_CTX_BLOCK;
  assign wr_is_ctx = !wr_global && (wr_block - FIRST_CTX_BLOCK) < BLOCK_W'(NUM_CTX);
  assign wr_ctx = CTX_W'(wr_block - FIRST_CTX_BLOCK);

  assign rd_block = rd_addr[AXIL_AW-1:BLOCK_LSB];
  assign rd_word = rd_addr[BLOCK_LSB-1:2];
  assign rd_global = rd_block < FIRST_CTX_BLOCK;
  assign rd_is_ctx = !rd_global && (rd_block - FIRST_CTX_BLOCK) < BLOCK_W'(NUM_CTX);
  assign rd_ctx = CTX_W'(rd_block - FIRST_CTX_BLOCK);

  // Global control
  assign wr_ctrl = wr_valid && wr_global && wr_addr[BLOCK_LSB:2] == G_CTRL;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiesce_r <= 1'b0;
    end else if (wr_ctrl) begin
      quiesce_r <= wr_data[CTRL_QUIESCE];
    end
  end

  // A read taken by jmd_jobq reaches AR one cycle later, so the stop goes out
  // already in the cycle the write that sets QUIESCE is performed. STATUS
  // follows the register itself.
  assign o_quiesce = quiesce_r || (wr_ctrl && wr_data[CTRL_QUIESCE]);

  // Egress reserve pool
  // The sum of every context's reserve is kept in a register, so an EGR_RSV
  // write only needs the old and new value of its own context.
  assign wr_reserve = wr_data[EGR_RSV_RESERVE_LSB+:PAGES_W];
  assign rsv_sum_new = rsv_sum_r - RSV_SUM_W'(egr_rsv_r[wr_ctx]) + RSV_SUM_W'(wr_reserve);
  assign rsv_fits = rsv_sum_new <= RSV_SUM_W'(EGR_PAGES);

  // Committed-rate bound
  // Like the reserves, the committed terms of all contexts are summed in a
  // register, and a RATE write swaps its own context's term.
  assign wr_rate = wr_data[RATE_COMMIT_LSB+:RATE_W];
  assign wr_ceil = wr_data[RATE_CEIL_LSB+:RATE_W];
  assign rate_sum_new = rate_sum_r - rate_term(rate_r[wr_ctx]) + rate_term(wr_rate);
  assign rate_fits = rate_sum_new <= RATE_SUM_W'(RATE_SUM_MAX) &&
      (wr_rate == '0 || wr_ceil == '0 ||
      (RATE_W + 1)'(wr_ceil) >= (RATE_W + 1)'(wr_rate) + (RATE_W + 1)'(RATE_CEIL_MARGIN));

  // Contexts
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    logic                  sel;
    logic                  disabled;
    logic                  wr_reg       [R_APR_CEIL+1];
    logic                  commit;
    logic                  commit_ok;
    logic                  pending_live;
    logic [RING_IDX_W-1:0] prod_now;
    logic                  at_once;
    logic                  commit_now;
    logic                  commit_pend;
    logic                  commit_busy;
    logic                  commit_err;
    logic [   PAGES_W-1:0] rsv_min;
    logic                  rsv_write;
    logic                  rsv_err;
    logic                  rate_err;
    logic [    EVENTS-1:0] event_set;
    logic [    EVENTS-1:0] event_w1c;

    assign sel = wr_valid && wr_is_ctx && wr_ctx == CTX_W'(c);
    assign disabled = i_ctx_state[c] == CTX_DISABLED;

    for (genvar r = 0; r <= R_APR_CEIL; r++) begin : g_reg
      assign wr_reg[r] = sel && wr_word == WORD_W'(r);
    end

    // Completion of a drain or reset
    // The cycle in which the context first shows DISABLED carries a done
    // event. RING_PROD, RING_CONS and the pending configuration read as 0 from
    // that cycle and their registers are cleared at its end. A write performed
    // in that cycle already finds the context disabled and wins over the clear.
    assign done[c] = i_evt_reset_done[c] || i_evt_drain_done[c];
    assign ring_prod[c] = done[c] ? '0 : ring_prod_r[c];
    assign ring_cons[c] = done[c] ? '0 : i_ring_cons[c];
    assign pending_valid[c] = pending_valid_r[c] && !done[c];

    // Commit
    // A commit in the cycle its pending configuration is applied is judged
    // against the state after that event.
    assign commit = wr_reg[R_CFG_COMMIT] && wr_data[CFG_COMMIT_COMMIT];
    assign commit_ok = mode_in_range(
        shadow_r[c].nr, shadow_r[c].nt, shadow_r[c].mod, shadow_r[c].k
    ) && egr_rsv_r[c] >= reserve_min(
        shadow_r[c].nt, shadow_r[c].mod
    );
    assign pending_live = pending_valid[c] && !i_cfg_apply[c];
    assign prod_now = ring_prod[c];
    assign at_once = disabled && prod_now == ring_cons[c];
    assign commit_err = commit && !commit_ok;
    assign commit_now = commit && commit_ok && at_once;
    assign commit_pend = commit && commit_ok && !at_once &&
        (!pending_live || prod_now == pending_idx_r[c]);
    assign commit_busy = commit && commit_ok && !at_once && pending_live &&
        prod_now != pending_idx_r[c];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_r[c]        <= MODE_RESET;
        pending_valid_r[c] <= 1'b0;
      end else begin
        if (commit_now) begin
          active_r[c] <= shadow_r[c];
        end else if (i_cfg_apply[c] && pending_valid[c]) begin
          active_r[c] <= pending_r[c];
        end
        if (commit_pend) begin
          pending_valid_r[c] <= 1'b1;
        end else if (commit_now || i_cfg_apply[c] || done[c]) begin
          pending_valid_r[c] <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (commit_pend) begin
        pending_r[c]     <= shadow_r[c];
        pending_idx_r[c] <= prod_now;
      end
    end

    // Reserve write
    // A pending configuration was checked against the reserve at its commit,
    // so the reserve must keep covering it until it comes into force.
    always_comb begin
      logic [PAGES_W-1:0] pending_min;
      rsv_min = reserve_min(active_r[c].nt, active_r[c].mod);
      pending_min = reserve_min(pending_r[c].nt, pending_r[c].mod);
      if (pending_valid[c] && pending_min > rsv_min) begin
        rsv_min = pending_min;
      end
    end

    assign rsv_write = wr_reg[R_EGR_RSV] && disabled;
    assign rsv_take[c] = rsv_write && rsv_fits && wr_reserve >= rsv_min;
    assign rsv_err = rsv_write && !rsv_take[c];

    assign rate_take[c] = wr_reg[R_RATE] && rate_fits;
    assign rate_err = wr_reg[R_RATE] && !rate_fits;

    // Shadow configuration
    // Fields are stored as written, in range or not, and checked at commit.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        shadow_r[c] <= MODE_RESET;
      end else begin
        if (wr_reg[R_CFG]) begin
          shadow_r[c].nr        <= wr_data[CFG_NR_LSB+:NR_W];
          shadow_r[c].nt        <= wr_data[CFG_NT_LSB+:NT_W];
          shadow_r[c].mod       <= mod_e'(wr_data[CFG_MOD_LSB+:MOD_W]);
          shadow_r[c].k         <= kmode_e'(wr_data[CFG_K_LSB+:K_W]);
          shadow_r[c].llr_scale <= wr_data[CFG_LLR_SCALE_LSB+:LLR_SCALE_W];
        end
        if (wr_reg[R_CFG_CLAMP]) begin
          shadow_r[c].clamp <= wr_data[CLAMP_W-1:0];
        end
      end
    end

    // Shares, space and ring
    // Values outside the documented range of WEIGHT, RING_SIZE and AXI_LIMIT
    // are ignored like any other refused write.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        weight_r[c]    <= WEIGHT_RESET;
        rate_r[c]      <= '0;
        ceil_r[c]      <= '0;
        smp_ceil_r[c]  <= 8'(SMP_SHARED_PAGES / 2);
        egr_rsv_r[c]   <= 8'(EGR_RSV_DEFAULT);
        egr_ceil_r[c]  <= 8'(EGR_SHARED_DEFAULT / 2);
        apr_ceil_r[c]  <= 8'(APR_SHARED_PAGES / 2);
        base_lo_r[c]   <= '0;
        base_hi_r[c]   <= '0;
        ring_size_r[c] <= RING_SIZE_RESET;
        ring_prod_r[c] <= '0;
        axi_limit_r[c] <= AXI_LIMIT_RESET;
      end else begin
        if (wr_reg[R_WEIGHT] && wr_data[WEIGHT_W-1:0] >= WEIGHT_W'(WEIGHT_MIN) &&
            wr_data[WEIGHT_W-1:0] <= WEIGHT_W'(WEIGHT_MAX)) begin
          weight_r[c] <= wr_data[WEIGHT_W-1:0];
        end
        if (rate_take[c]) begin
          rate_r[c] <= wr_rate;
          ceil_r[c] <= wr_ceil;
        end
        if (wr_reg[R_SMP_CEIL] && disabled) begin
          smp_ceil_r[c] <= wr_data[SMP_CEIL_PAGES_LSB+:PAGES_W];
        end
        if (wr_reg[R_APR_CEIL] && disabled) begin
          apr_ceil_r[c] <= wr_data[APR_CEIL_PAGES_LSB+:PAGES_W];
        end
        if (rsv_take[c]) begin
          egr_rsv_r[c]  <= wr_reserve;
          egr_ceil_r[c] <= wr_data[EGR_RSV_CEIL_LSB+:PAGES_W];
        end
        if (wr_reg[R_RING_BASE_LO] && disabled) begin
          base_lo_r[c] <= wr_data[RING_BASE_LO_ADDR_LSB+:BASE_LO_W];
        end
        if (wr_reg[R_RING_BASE_HI] && disabled) begin
          base_hi_r[c] <= wr_data[BASE_HI_W-1:0];
        end
        if (wr_reg[R_RING_SIZE] && disabled && wr_data[RING_SIZE_W-1:0] >= RING_SIZE_W'(RING_SIZE_MIN)
            && wr_data[RING_SIZE_W-1:0] <= RING_SIZE_W'(RING_SIZE_MAX)) begin
          ring_size_r[c] <= wr_data[RING_SIZE_W-1:0];
        end
        if (wr_reg[R_RING_PROD]) begin
          ring_prod_r[c] <= wr_data[RING_IDX_W-1:0];
        end else if (done[c]) begin
          ring_prod_r[c] <= '0;
        end
        if (wr_reg[R_AXI_LIMIT] && wr_data[LIMIT_W-1:0] >= LIMIT_W'(AXI_LIMIT_MIN) &&
            wr_data[LIMIT_W-1:0] <= LIMIT_W'(AXI_LIMIT_MAX)) begin
          axi_limit_r[c] <= wr_data[LIMIT_W-1:0];
        end
      end
    end

    // Commands
    // Commands and the statistics clear leave without a register, so jmd_ctx
    // acts on them in the cycle the write is performed and judges a command
    // against the state of that cycle. The path is the write decode here and
    // the state update there, well inside a cycle.
    assign o_cmd_enable[c] = wr_reg[R_CTX_CMD] && wr_data[CMD_ENABLE];
    assign o_cmd_drain[c] = wr_reg[R_CTX_CMD] && wr_data[CMD_DRAIN];
    assign o_cmd_reset[c] = wr_reg[R_CTX_CMD] && wr_data[CMD_RESET];
    assign o_stat_clr[c] = wr_reg[R_STAT_CLR] && wr_data[STAT_CLR_CLEAR];

    // Events
    // A bit set by hardware in the cycle of a W1C write stays set.
    assign event_set[EVT_FAULT] = i_evt_fault[c];
    assign event_set[EVT_RESET_DONE] = i_evt_reset_done[c];
    assign event_set[EVT_DRAIN_DONE] = i_evt_drain_done[c];
    assign event_set[EVT_CFG_ERR] = commit_err;
    assign event_set[EVT_CFG_BUSY] = commit_busy;
    assign event_set[EVT_RSV_ERR] = rsv_err;
    assign event_set[EVT_RATE_ERR] = rate_err;
    assign event_w1c = wr_reg[R_EVENT] ? wr_data[EVENTS-1:0] : '0;
    assign event_nxt[c] = (event_r[c] & ~event_w1c) | event_set;
    assign event_en_nxt[c] = wr_reg[R_EVENT_EN] ? wr_data[EVENTS-1:0] : event_en_r[c];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        event_r[c]    <= '0;
        event_en_r[c] <= '0;
      end else begin
        event_r[c]    <= event_nxt[c];
        event_en_r[c] <= event_en_nxt[c];
      end
    end

    assign irq_status[c] = (event_r[c] & event_en_r[c]) != '0;

    // Outputs
    assign o_ring_base[c] = {base_hi_r[c], base_lo_r[c], RING_BASE_LO_ADDR_LSB'(0)};
    assign o_ring_size[c] = ring_size_r[c];
    assign o_ring_prod[c] = ring_prod[c];
    assign o_axi_limit[c] = axi_limit_r[c];
    assign o_cfg_active[c] = active_r[c];
    assign o_cfg_pending[c] = pending_r[c];
    assign o_cfg_pending_valid[c] = pending_valid[c];
    assign o_cfg_pending_idx[c] = pending_idx_r[c];
    assign o_weight[c] = weight_r[c];
    assign o_rate[c] = rate_r[c];
    assign o_ceil[c] = ceil_r[c];
    assign o_smp_ceil[c] = smp_ceil_r[c];
    assign o_egr_rsv[c] = egr_rsv_r[c];
    assign o_egr_ceil[c] = egr_ceil_r[c];
    assign o_apr_ceil[c] = apr_ceil_r[c];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_sum_r <= RSV_SUM_W'(NUM_CTX * EGR_RSV_DEFAULT);
    end else if (rsv_take != '0) begin
      rsv_sum_r <= rsv_sum_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_sum_r <= '0;
    end else if (rate_take != '0) begin
      rate_sum_r <= rate_sum_new;
    end
  end

  // Interrupt, registered from the next event state so it follows IRQ_STATUS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if ((event_nxt[c] & event_en_nxt[c]) != '0) begin
          irq_r <= 1'b1;
        end
      end
    end
  end

  assign o_irq = i_rst_n && irq_r;

  // Read data
  always_comb begin
    rd_data = '0;
    if (rd_global) begin
      case (rd_addr[BLOCK_LSB:2])
        G_ID:         rd_data = ID_VALUE;
        G_CAPS: begin
          rd_data[CAPS_NUM_CTX_LSB+:CAPS_NUM_CTX_W] = CAPS_NUM_CTX_W'(NUM_CTX);
          rd_data[CAPS_NR_MAX_LSB+:CAPS_NR_MAX_W]   = CAPS_NR_MAX_W'(NR_MAX);
          rd_data[CAPS_NT_MAX_LSB+:CAPS_NT_MAX_W]   = CAPS_NT_MAX_W'(NT_MAX);
          rd_data[CAPS_K_MAX_LSB+:CAPS_K_MAX_W]     = CAPS_K_MAX_W'(K_MAX);
          rd_data[CAPS_APRI]                        = 1'b1;
        end
        G_CTRL:       rd_data[CTRL_QUIESCE] = quiesce_r;
        G_STATUS:     rd_data[STATUS_QUIESCED] = i_quiesced && quiesce_r;
        G_IRQ_STATUS: rd_data[NUM_CTX-1:0] = irq_status;
        G_POOLS: begin
          rd_data[POOLS_SMP_LSB+:PAGES_W] = PAGES_W'(SMP_SHARED_PAGES);
          rd_data[POOLS_APR_LSB+:PAGES_W] = i_apr_free_pages;
          rd_data[POOLS_EGR_LSB+:PAGES_W] = PAGES_W'(RSV_SUM_W'(EGR_PAGES) - rsv_sum_r);
        end
        default:      rd_data = '0;
      endcase
    end else if (rd_is_ctx) begin
      case (rd_word)
        R_CFG:
        rd_data = cfg_word(
          shadow_r[rd_ctx].nr,
          shadow_r[rd_ctx].nt,
          shadow_r[rd_ctx].mod,
          shadow_r[rd_ctx].k,
          shadow_r[rd_ctx].llr_scale
        );
        R_CFG_CLAMP: rd_data[CLAMP_W-1:0] = shadow_r[rd_ctx].clamp;
        R_CFG_STATUS: begin
          if (pending_valid[rd_ctx]) begin
            rd_data[CFG_STATUS_PENDING] = 1'b1;
            rd_data[CFG_STATUS_PENDING_IDX_LSB+:RING_IDX_W] = pending_idx_r[rd_ctx];
          end
        end
        R_CFG_ACTIVE:
        rd_data = cfg_word(
          active_r[rd_ctx].nr,
          active_r[rd_ctx].nt,
          active_r[rd_ctx].mod,
          active_r[rd_ctx].k,
          active_r[rd_ctx].llr_scale
        );
        R_CFG_ACT_CLMP: rd_data[CLAMP_W-1:0] = active_r[rd_ctx].clamp;
        R_WEIGHT: rd_data[WEIGHT_W-1:0] = weight_r[rd_ctx];
        R_RATE: begin
          rd_data[RATE_COMMIT_LSB+:RATE_W] = rate_r[rd_ctx];
          rd_data[RATE_CEIL_LSB+:RATE_W]   = ceil_r[rd_ctx];
        end
        R_SMP_CEIL: rd_data[SMP_CEIL_PAGES_LSB+:PAGES_W] = smp_ceil_r[rd_ctx];
        R_EGR_RSV: begin
          rd_data[EGR_RSV_RESERVE_LSB+:PAGES_W] = egr_rsv_r[rd_ctx];
          rd_data[EGR_RSV_CEIL_LSB+:PAGES_W]    = egr_ceil_r[rd_ctx];
        end
        R_RING_BASE_LO: rd_data[RING_BASE_LO_ADDR_LSB+:BASE_LO_W] = base_lo_r[rd_ctx];
        R_RING_BASE_HI: rd_data[BASE_HI_W-1:0] = base_hi_r[rd_ctx];
        R_RING_SIZE: rd_data[RING_SIZE_W-1:0] = ring_size_r[rd_ctx];
        R_RING_PROD: rd_data[RING_IDX_W-1:0] = ring_prod[rd_ctx];
        R_RING_CONS: rd_data[RING_IDX_W-1:0] = ring_cons[rd_ctx];
        R_AXI_LIMIT: rd_data[LIMIT_W-1:0] = axi_limit_r[rd_ctx];
        R_CTX_STATE: begin
          rd_data[CTX_STATE_STATE_LSB+:STATE_W] = i_ctx_state[rd_ctx];
          rd_data[CTX_STATE_EPOCH_LSB+:EPOCH_W] = i_ctx_epoch[rd_ctx];
        end
        R_FAULT: rd_data[FAULT_W-1:0] = i_fault_cause[rd_ctx];
        R_EVENT: rd_data[EVENTS-1:0] = event_r[rd_ctx];
        R_EVENT_EN: rd_data[EVENTS-1:0] = event_en_r[rd_ctx];
        R_APR_CEIL: rd_data[APR_CEIL_PAGES_LSB+:PAGES_W] = apr_ceil_r[rd_ctx];
        R_STAT_APR_DROP: rd_data = i_stat[rd_ctx][STAT_APR_DROP];
        R_STAT_APR_LEN: rd_data = i_stat[rd_ctx][STAT_APR_LEN];
        default: begin
          if (rd_word >= R_STAT_VEC && rd_word <= R_STAT_QR) begin
            rd_data = i_stat[rd_ctx][STAT_IDX_W'(rd_word-R_STAT_VEC)];
          end
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  int rsv_sum_check;

  always_comb begin
    rsv_sum_check = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      rsv_sum_check += int'(egr_rsv_r[c]);
    end
  end

  // The reserve sum register matches the reserves
  a_rsv_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsv_sum_check == int'(rsv_sum_r) && rsv_sum_check <= EGR_PAGES);
  a_one_reserve_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rsv_take));

  // The committed-rate sum register matches the rates and stays in bound
  int rate_sum_check;

  always_comb begin
    rate_sum_check = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      rate_sum_check += int'(rate_term(rate_r[c]));
    end
  end

  a_rate_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rate_sum_check == int'(rate_sum_r) && rate_sum_check <= RATE_SUM_MAX);
  a_one_rate_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rate_take));
  a_irq_follows_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == (irq_status != '0));

  // Only checked configurations come into force, and the reserve covers them
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_check
    a_reserve_covers_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) egr_rsv_r[c] >= reserve_min(
        active_r[c].nt, active_r[c].mod
    ));
    a_reserve_covers_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pending_valid[c] |-> egr_rsv_r[c] >= reserve_min(
        pending_r[c].nt, pending_r[c].mod
    ));
    a_active_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_in_range(
        active_r[c].nr, active_r[c].nt, active_r[c].mod, active_r[c].k
    ));
    a_ceiling_above_rate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rate_r[c] == '0 || ceil_r[c] == '0 || int'(ceil_r[c]) >= int'(rate_r[c]) + RATE_CEIL_MARGIN);
    a_pending_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_valid[c] |-> mode_in_range(
        pending_r[c].nr, pending_r[c].nt, pending_r[c].mod, pending_r[c].k
    ));
  end
`endif

endmodule
