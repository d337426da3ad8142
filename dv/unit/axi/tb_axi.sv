// jmd_jobq testbench: read master, trackers, rings and channel buffers against a memory model
module tb_axi;
  import jmd_pkg::*;
  import tb_common_pkg::*;

  timeunit 1ns; timeprecision 10ps;

  localparam longint TIMEOUT_CYCLES = 400000;
  localparam int DESC_PER_PHASE = 40;
  localparam int RING_IDX_W = 16;
  localparam int HBUF_BEAT_W = 6;
  localparam int AR_QUEUE_DEPTH = 2;
  localparam longint QUIESCE_START = 1500;
  localparam longint SLOW_START = 600;
  localparam longint SLOW_END = 900;
  localparam longint QUIESCE_HOLD = 200;
  localparam longint QUIESCE_LIMIT = 5000;
  localparam logic [AXI_AW-1:0] BLOCK_AREA = 40'h00_1000_0000;

  // Scenario contexts
  localparam int CTX_LIMIT_STEP = (NUM_CTX > 6) ? 6 : 0;
  localparam int CTX_CHAN_ERR = 1 % NUM_CTX;
  localparam int CTX_DESC_ERR = 2 % NUM_CTX;
  localparam int CTX_BAD_DESC = 3 % NUM_CTX;
  localparam int CTX_RING_ERR = 0;
  localparam int CTX_RESET = (NUM_CTX > 5) ? 5 : 1;
  localparam int RESET_PHASE = (NUM_CTX > 5) ? 0 : 1;

  localparam int FAULT_AXI = 0;
  localparam int FAULT_DESC = 1;
  localparam int FAULT_RING = 2;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Reset flow of one context
  localparam int FLOW_NONE = 0;
  localparam int FLOW_FAULTED = 1;
  localparam int FLOW_RESETTING = 2;
  localparam int FLOW_FLUSHED = 3;
  localparam int FLOW_DISABLED = 4;

  typedef struct {
    logic [AXI_AW-1:0]    addr;
    logic [BLK_LEN_W-1:0] len;
    mode_t                mode;
    int                   beats;
    bit                   bad;
    bit                   failed;
  } desc_t;

  typedef struct {
    int                id;
    logic [AXI_AW-1:0] addr;
    int                beats;
    int                sent;
    int                ctx;
    bit                is_desc;
    longint            ready;
    longint            order;
    int                err_beat;
    bit                err_after;
    logic [1:0]        err_resp;
  } burst_t;

  typedef struct {
    longint            due;
    logic [AXI_DW-1:0] data;
    int                beat;
  } hbuf_read_t;

  logic                         clk;
  logic                         rst_n;

  // DUT ports
  logic                         m_arvalid;
  logic                         m_arready;
  logic       [     AXI_AW-1:0] m_araddr;
  logic       [    AXI_IDW-1:0] m_arid;
  logic       [            7:0] m_arlen;
  logic       [            2:0] m_arsize;
  logic       [            1:0] m_arburst;
  logic                         m_rvalid;
  logic                         m_rready;
  logic       [     AXI_DW-1:0] m_rdata;
  logic       [    AXI_IDW-1:0] m_rid;
  logic       [            1:0] m_rresp;
  logic                         m_rlast;
  logic       [     AXI_AW-1:0] ring_base         [NUM_CTX];
  logic       [            3:0] ring_size         [NUM_CTX];
  logic       [ RING_IDX_W-1:0] ring_prod         [NUM_CTX];
  logic       [ RING_IDX_W-1:0] ring_cons         [NUM_CTX];
  logic       [            3:0] axi_limit         [NUM_CTX];
  logic                         quiesce;
  logic                         quiesced;
  mode_t                        cfg_active        [NUM_CTX];
  mode_t                        cfg_pending       [NUM_CTX];
  logic       [    NUM_CTX-1:0] cfg_pending_valid;
  logic       [ RING_IDX_W-1:0] cfg_pending_idx   [NUM_CTX];
  logic       [    NUM_CTX-1:0] cfg_apply;
  logic       [    NUM_CTX-1:0] job_valid;
  qr_job_t                      job               [NUM_CTX];
  logic       [  BLK_LEN_W-1:0] job_len           [NUM_CTX];
  logic                         qr_grant;
  logic       [      CTX_W-1:0] qr_grant_ctx;
  logic                         job_start;
  qr_job_t                      job_start_job;
  logic                         hbuf_rd;
  logic       [      CTX_W-1:0] hbuf_rd_ctx;
  logic       [HBUF_BEAT_W-1:0] hbuf_rd_beat;
  logic       [     AXI_DW-1:0] hbuf_rd_data;
  logic                         hbuf_free;
  logic       [      CTX_W-1:0] hbuf_free_ctx;
  ctx_state_e                   ctx_state         [NUM_CTX];
  logic       [    EPOCH_W-1:0] ctx_epoch         [NUM_CTX];
  logic       [    NUM_CTX-1:0] ctx_flush;
  logic       [    NUM_CTX-1:0] ctx_busy;
  logic                         fault;
  logic       [      CTX_W-1:0] fault_ctx;
  logic       [            3:0] fault_cause;

  initial clk = 1'b0;
  always #1.25 clk = !clk;

  jmd_jobq u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .o_m_arvalid        (m_arvalid),
      .i_m_arready        (m_arready),
      .o_m_araddr         (m_araddr),
      .o_m_arid           (m_arid),
      .o_m_arlen          (m_arlen),
      .o_m_arsize         (m_arsize),
      .o_m_arburst        (m_arburst),
      .i_m_rvalid         (m_rvalid),
      .o_m_rready         (m_rready),
      .i_m_rdata          (m_rdata),
      .i_m_rid            (m_rid),
      .i_m_rresp          (m_rresp),
      .i_m_rlast          (m_rlast),
      .i_ring_base        (ring_base),
      .i_ring_size        (ring_size),
      .i_ring_prod        (ring_prod),
      .o_ring_cons        (ring_cons),
      .i_axi_limit        (axi_limit),
      .i_quiesce          (quiesce),
      .o_quiesced         (quiesced),
      .i_cfg_active       (cfg_active),
      .i_cfg_pending      (cfg_pending),
      .i_cfg_pending_valid(cfg_pending_valid),
      .i_cfg_pending_idx  (cfg_pending_idx),
      .o_cfg_apply        (cfg_apply),
      .o_job_valid        (job_valid),
      .o_job              (job),
      .o_job_len          (job_len),
      .i_qr_grant         (qr_grant),
      .i_qr_grant_ctx     (qr_grant_ctx),
      .o_job_start        (job_start),
      .o_job_start_job    (job_start_job),
      .i_hbuf_rd          (hbuf_rd),
      .i_hbuf_rd_ctx      (hbuf_rd_ctx),
      .i_hbuf_rd_beat     (hbuf_rd_beat),
      .o_hbuf_rd_data     (hbuf_rd_data),
      .i_hbuf_free        (hbuf_free),
      .i_hbuf_free_ctx    (hbuf_free_ctx),
      .i_ctx_state        (ctx_state),
      .i_ctx_epoch        (ctx_epoch),
      .i_ctx_flush        (ctx_flush),
      .o_ctx_busy         (ctx_busy),
      .o_fault            (fault),
      .o_fault_ctx        (fault_ctx),
      .o_fault_cause      (fault_cause)
  );

  tb_random                       rng;
  longint                         cycle;
  int unsigned                    errors;

  // Memory model
  logic        [      AXI_DW-1:0] ring_mem            [logic     [AXI_AW-1:0]];
  burst_t                         bursts              [      $];
  longint                         burst_order;
  bit          [AXI_TRACKERS-1:0] id_busy;
  int                             bus_out             [NUM_CTX];
  int                             bus_out_max         [NUM_CTX];
  int                             last_rid;
  logic                           ar_wait;
  logic        [      AXI_AW-1:0] ar_prev_addr;
  logic        [     AXI_IDW-1:0] ar_prev_id;
  logic        [             7:0] ar_prev_len;

  // Context model, acting for jmd_csr and jmd_ctx
  ctx_state_e                     state               [NUM_CTX];
  int                             epoch               [NUM_CTX];
  int                             phase               [NUM_CTX];
  int                             flow                [NUM_CTX];
  longint                         flow_timer          [NUM_CTX];
  int                             prod                [NUM_CTX];
  int                             posted              [NUM_CTX];
  int                             phase_left          [NUM_CTX];
  desc_t                          descs               [NUM_CTX]                [$];
  int                             desc_read_next      [NUM_CTX];
  int                             chan_next           [NUM_CTX];
  int                             chan_left           [NUM_CTX];
  logic        [      AXI_AW-1:0] chan_addr           [NUM_CTX];
  int                             job_next            [NUM_CTX];
  mode_t                          active              [NUM_CTX];
  mode_t                          pending             [NUM_CTX];
  bit                             pending_valid       [NUM_CTX];
  int                             pending_idx         [NUM_CTX];
  mode_t                          tail_mode           [NUM_CTX];
  int                             limit               [NUM_CTX];

  // Reads as the read master counts them, from its grant to one cycle after
  // the last beat, and the most that may be on the bus after a lower limit
  int                             granted             [NUM_CTX];
  int                             closed_last         [NUM_CTX];
  int                             bus_limit           [NUM_CTX];
  longint                         limit_step_at;

  // Scenario state
  bit                             arm_chan_err;
  bit                             arm_desc_err;
  bit                             bad_desc_posted;
  bit                             ring_err_posted;
  bit                             reset_done;
  int                             fail_index          [NUM_CTX];
  bit          [             3:0] fault_expect        [NUM_CTX];
  bit          [             3:0] fault_seen          [NUM_CTX];
  int                             fault_reports       [NUM_CTX];
  int                             ars_since_stop      [NUM_CTX];
  int                             quiesce_phase;
  longint                         quiesce_timer;

  // Job consumer, acting for jmd_sched and jmd_sqrd
  int                             sq_phase;
  int                             sq_ctx;
  int                             sq_beat;
  int                             sq_wait;
  int                             sq_epoch;
  qr_job_t                        sq_job;
  logic        [   BLK_LEN_W-1:0] sq_len;
  desc_t                          sq_desc;
  hbuf_read_t                     hbuf_reads          [      $];

  // Coverage
  int                             cov_interleave;
  int                             cov_out_of_order;
  int                             cov_split;
  int                             cov_cross_checked;
  int                             cov_mid_error;
  int                             cov_limit_hit;
  int                             cov_apply;
  int                             cov_jobs;
  int                             cov_beats;
  int                             cov_resets;
  int                             cov_ring_wrap;
  int                             cov_trackers_full;
  int                             cov_lowered_below;
  int                             cov_lowered_request;
  int                             cov_held_by_lower;

  function automatic void error(string text);
    if (errors < 20) begin
      $display("FAIL cycle %0d: %s", cycle, text);
    end
    errors++;
  endfunction

  // Channel block contents are a hash of the beat address
  function automatic logic [63:0] mix64(logic [63:0] x);
    x = (x ^ (x >> 30)) * 64'hbf58476d1ce4e5b9;
    x = (x ^ (x >> 27)) * 64'h94d049bb133111eb;
    return x ^ (x >> 31);
  endfunction

  function automatic logic [AXI_DW-1:0] block_word(logic [AXI_AW-1:0] addr);
    logic [59:0] key = 60'(addr >> 4);
    return {mix64({key, 4'h1}), mix64({key, 4'h0})};
  endfunction

  function automatic int block_beats(logic [NR_W-1:0] nr, logic [NT_W-1:0] nt);
    return 1 + (int'(nr) * int'(nt) + 3) / 4;
  endfunction

  function automatic mode_t random_mode();
    mode_t mode;
    int    nt_top;
    mode = '0;
    mode.nr = NR_W'(4 + rng.below(NR_MAX - 3));
    nt_top = (int'(mode.nr) < NT_MAX) ? int'(mode.nr) : NT_MAX;
    mode.nt = NT_W'(2 + rng.below(nt_top - 1));
    mode.mod = mod_e'(rng.below(3));
    mode.k = kmode_e'(rng.below((K_MAX >= 16) ? 3 : 2));
    mode.llr_scale = LLR_SCALE_W'(rng.next());
    mode.clamp = CLAMP_W'(rng.next());
    return mode;
  endfunction

  function automatic int addr_ctx(logic [AXI_AW-1:32] region);
    return int'(region) - 1;
  endfunction

  function automatic logic [AXI_AW-1:0] ctx_region(int c);
    return AXI_AW'(c + 1) << 32;
  endfunction

  // The helpers take a context number as an int and use its low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int ring_entries(int c);
    return 1 << int'(ring_size[c]);
  endfunction

  function automatic logic [AXI_AW-1:0] slot_addr(int c, int index);
    int offset = 16 * (index % ring_entries(c));
    return ring_base[c] + AXI_AW'(offset);
  endfunction

  function automatic int ring_used(int c);
    return (prod[c] - int'(ring_cons[c])) & 'hffff;
  endfunction

  // Context phases
  task automatic start_phase(int c);
    phase_left[c] = DESC_PER_PHASE;
    posted[c] = 0;
    prod[c] = 0;
    descs[c].delete();
    desc_read_next[c] = 0;
    chan_next[c] = 0;
    chan_left[c] = 0;
    job_next[c] = 0;
    fail_index[c] = -1;
    ars_since_stop[c] = -1;
    tail_mode[c] = active[c];
    state[c] = CTX_RUNNING;
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // Descriptor posting
  task automatic post_descriptor(int c, bit make_bad);
    desc_t              desc;
    logic  [AXI_DW-1:0] word;
    int                 page;
    int                 back;
    int                 pick;
    if (pending_valid[c] && pending_idx[c] == (prod[c] & 'hffff)) begin
      tail_mode[c] = pending[c];
    end
    desc.mode = tail_mode[c];
    desc.mode.apri = rng.chance(30);
    desc.beats = block_beats(desc.mode.nr, desc.mode.nt);
    desc.len = BLK_LEN_W'(1 + rng.below(65535));
    page = int'(rng.below(4096));
    if (rng.chance(30)) begin
      // Straddle a 4 KB boundary by 1 to beats-1 beats
      back = 16 * (1 + int'(rng.below(desc.beats - 1)));
      desc.addr = ctx_region(c) + BLOCK_AREA + AXI_AW'(page) * 4096 + 4096 - AXI_AW'(back);
    end else begin
      desc.addr = ctx_region(c) + BLOCK_AREA + AXI_AW'(page) * 4096 + AXI_AW'(16 * rng.below(256));
    end
    desc.bad = make_bad;
    desc.failed = 1'b0;
    word = '0;
    word[39:0] = desc.addr;
    word[79:64] = desc.len;
    word[80] = desc.mode.apri;
    if (make_bad) begin
      pick = int'(rng.below(4));
      case (pick)
        0: word[79:64] = '0;
        1: word[3:0] = 4'(1 + rng.below(15));
        2: word[40+rng.below(24)] = 1'b1;
        default: word[81+rng.below(47)] = 1'b1;
      endcase
    end
    ring_mem[slot_addr(c, posted[c])] = word;
    descs[c].push_back(desc);
    posted[c]++;
    prod[c] = (prod[c] + 1) & 'hffff;
    if (posted[c] > ring_entries(c)) begin
      cov_ring_wrap++;
    end
    phase_left[c]--;
  endtask

  // Read address channel
  task automatic monitor_ar();
    burst_t b;
    int     c;
    int     n;
    desc_t  desc;
    if (ar_wait && !(m_arvalid && m_araddr == ar_prev_addr && m_arid == ar_prev_id &&
                     m_arlen == ar_prev_len)) begin
      error("AR changed or dropped before ARREADY");
    end
    ar_wait = m_arvalid && !m_arready;
    ar_prev_addr = m_araddr;
    ar_prev_id = m_arid;
    ar_prev_len = m_arlen;
    if (!(m_arvalid && m_arready)) begin
      return;
    end

    if (m_arsize != 3'd4 || m_arburst != 2'b01 || m_araddr[3:0] != '0) begin
      error($sformatf("AR size %0d burst %0d addr %h", m_arsize, m_arburst, m_araddr));
    end
    if (int'(m_araddr[11:4]) + int'(m_arlen) > 255) begin
      error($sformatf("burst at %h of %0d beats crosses 4 KB", m_araddr, m_arlen + 1));
    end
    if (id_busy[m_arid]) begin
      error($sformatf("ARID %0d reused while outstanding", m_arid));
    end
    if (quiesce_phase == 2) begin
      error("read issued while quiesced");
    end
    c = addr_ctx(m_araddr[AXI_AW-1:32]);
    if (c < 0 || c >= NUM_CTX) begin
      error($sformatf("AR address %h outside every context", m_araddr));
      return;
    end
    // A stopped context may still have reads in the address queue, so its
    // reads are an error only once two reads have left since the stop.
    if (ars_since_stop[c] >= AR_QUEUE_DEPTH) begin
      error($sformatf("ctx %0d reads after it stopped in state %s", c, state[c].name()));
    end
    for (int i = 0; i < NUM_CTX; i++) begin
      if (ars_since_stop[i] >= 0) begin
        ars_since_stop[i]++;
      end
    end
    if (state[c] == CTX_DISABLED) begin
      error($sformatf("context %0d reads while disabled", c));
    end

    b.id = int'(m_arid);
    b.addr = m_araddr;
    b.beats = int'(m_arlen) + 1;
    b.sent = 0;
    b.ctx = c;
    b.is_desc = m_araddr < ctx_region(c) + BLOCK_AREA;
    // A slow stretch of memory early on fills every tracker
    if (cycle >= SLOW_START && cycle < SLOW_END || rng.chance(8)) begin
      b.ready = cycle + 100 + longint'(rng.below(200));
    end else begin
      b.ready = cycle + 2 + longint'(rng.below(40));
    end
    b.order = burst_order++;
    b.err_beat = -1;
    b.err_after = rng.chance(50);
    b.err_resp = RESP_OKAY;

    if (b.is_desc) begin
      // Descriptors in ring order, only posted ones, one beat each
      n = desc_read_next[c];
      if (b.beats != 1 || m_araddr != slot_addr(c, n) || n >= posted[c]) begin
        error($sformatf(
              "ctx %0d descriptor read %h len %0d, expected index %0d of %0d at %h",
              c,
              m_araddr,
              b.beats,
              n,
              posted[c],
              slot_addr(
                  c, n
              )
              ));
      end
      desc_read_next[c]++;
      if (arm_desc_err && c == CTX_DESC_ERR) begin
        arm_desc_err = 1'b0;
        b.err_beat = 0;
        b.err_resp = RESP_DECERR;
        fault_expect[c][FAULT_AXI] = 1'b1;
        fail_index[c] = n;
      end
    end else begin
      // Channel blocks in descriptor order, split only at 4 KB
      if (chan_left[c] == 0) begin
        n = chan_next[c];
        if (n >= desc_read_next[c] || n >= descs[c].size()) begin
          error($sformatf("ctx %0d channel read %h before its descriptor", c, m_araddr));
          return;
        end
        desc = descs[c][n];
        chan_left[c] = desc.beats;
        chan_addr[c] = desc.addr;
      end else begin
        cov_split++;
      end
      if (m_araddr != chan_addr[c] || b.beats > chan_left[c] ||
          (b.beats < chan_left[c] && ((m_araddr + AXI_AW'(16 * b.beats)) & 40'hfff) != 0)) begin
        error($sformatf(
              "ctx %0d channel read %h of %0d beats, expected %h with %0d left",
              c,
              m_araddr,
              b.beats,
              chan_addr[c],
              chan_left[c]
              ));
      end
      chan_left[c] -= b.beats;
      chan_addr[c] += AXI_AW'(16 * b.beats);
      if (arm_chan_err && c == CTX_CHAN_ERR && b.beats >= 3) begin
        arm_chan_err = 1'b0;
        b.err_beat = 1 + int'(rng.below(b.beats - 2));
        b.err_resp = RESP_SLVERR;
        fault_expect[c][FAULT_AXI] = 1'b1;
        fail_index[c] = chan_next[c];
        cov_mid_error++;
      end
      if (chan_left[c] == 0) begin
        chan_next[c]++;
      end
    end

    id_busy[m_arid] = 1'b1;
    if (id_busy == '1) begin
      cov_trackers_full++;
    end
    bus_out[c]++;
    if (bus_out[c] > bus_limit[c]) begin
      error($sformatf("ctx %0d has %0d reads outstanding, limit %0d", c, bus_out[c], bus_limit[c]));
    end
    if (bus_out[c] > bus_out_max[c]) begin
      bus_out_max[c] = bus_out[c];
    end
    if (bus_out[c] == limit[c] && limit[c] >= 2) begin
      cov_limit_hit++;
    end
    bursts.push_back(b);
  endtask

  // Read data channel
  task automatic drive_r();
    int     pick;
    int     ready [$];
    burst_t b;
    bit     older;

    if (m_rvalid && m_rready) begin
      pick = -1;
      foreach (bursts[i]) begin
        if (bursts[i].id == int'(m_rid)) begin
          pick = i;
        end
      end
      bursts[pick].sent++;
      cov_beats++;
      if (bursts[pick].sent == bursts[pick].beats) begin
        b = bursts[pick];
        older = 1'b0;
        foreach (bursts[i]) begin
          if (bursts[i].order < b.order) begin
            older = 1'b1;
          end
        end
        if (older) begin
          cov_out_of_order++;
        end
        id_busy[b.id] = 1'b0;
        bus_out[b.ctx]--;
        closed_last[b.ctx]++;
        bursts.delete(pick);
      end
    end else if (m_rvalid) begin
      return;
    end

    m_rvalid <= 1'b0;
    foreach (bursts[i]) begin
      if (bursts[i].ready <= cycle) begin
        ready.push_back(i);
      end
    end
    if (ready.size() == 0 || !rng.chance(85)) begin
      return;
    end
    pick = ready[rng.below(ready.size())];
    foreach (ready[i]) begin
      if (bursts[ready[i]].id == last_rid && rng.chance(50)) begin
        pick = ready[i];
      end
    end
    b = bursts[pick];
    if (last_rid >= 0 && b.id != last_rid && id_busy[last_rid]) begin
      foreach (bursts[i]) begin
        if (bursts[i].id == last_rid && bursts[i].sent > 0) begin
          cov_interleave++;
        end
      end
    end
    last_rid = b.id;
    m_rvalid <= 1'b1;
    m_rid <= AXI_IDW'(b.id);
    m_rlast <= b.sent == b.beats - 1;
    if (b.err_beat >= 0 && (b.sent == b.err_beat || (b.err_after && b.sent > b.err_beat))) begin
      m_rresp <= b.err_resp;
      m_rdata <= {2{rng.next()}};
    end else if (b.is_desc) begin
      m_rresp <= RESP_OKAY;
      if (!ring_mem.exists(b.addr)) begin
        error($sformatf("descriptor read of an unwritten slot %h", b.addr));
        m_rdata <= '0;
      end else begin
        m_rdata <= ring_mem[b.addr];
      end
    end else begin
      m_rresp <= RESP_OKAY;
      m_rdata <= block_word(b.addr + AXI_AW'(16 * b.sent));
    end
  endtask

  // Job consumer: grant, check the job, read the buffer, free it
  task automatic consume_jobs();
    int    candidates[$];
    desc_t desc;

    if (hbuf_reads.size() != 0 && hbuf_reads[0].due == cycle) begin
      if (hbuf_rd_data !== hbuf_reads[0].data) begin
        error($sformatf(
              "ctx %0d buffer beat %0d: %h, expected %h",
              sq_ctx,
              hbuf_reads[0].beat,
              hbuf_rd_data,
              hbuf_reads[0].data
              ));
      end
      void'(hbuf_reads.pop_front());
    end
    if (job_start && sq_phase != 2) begin
      error("job start without a grant");
    end
    qr_grant  <= 1'b0;
    hbuf_rd   <= 1'b0;
    hbuf_free <= 1'b0;

    case (sq_phase)
      0: begin
        if (sq_wait > 0) begin
          sq_wait--;
          return;
        end
        for (int c = 0; c < NUM_CTX; c++) begin
          if (job_valid[c] && state[c] == CTX_RUNNING && ctx_state[c] == CTX_RUNNING) begin
            candidates.push_back(c);
          end
        end
        if (candidates.size() == 0) begin
          return;
        end
        sq_ctx   = candidates[rng.below(candidates.size())];
        sq_epoch = epoch[sq_ctx];
        qr_grant <= 1'b1;
        qr_grant_ctx <= CTX_W'(sq_ctx);
        sq_phase = 1;
      end
      1: begin
        sq_job   = job[sq_ctx];
        sq_len   = job_len[sq_ctx];
        sq_phase = 2;
      end
      2: begin
        if (!job_start) begin
          error($sformatf("no job start after the grant of ctx %0d", sq_ctx));
          sq_phase = 0;
          return;
        end
        if (job_start_job != sq_job) begin
          error("started job differs from the granted one");
        end
        if (job_next[sq_ctx] >= descs[sq_ctx].size()) begin
          error($sformatf("ctx %0d job %0d was never posted", sq_ctx, job_next[sq_ctx]));
          sq_phase = 0;
          return;
        end
        desc = descs[sq_ctx][job_next[sq_ctx]];
        if (desc.bad || (fail_index[sq_ctx] >= 0 && job_next[sq_ctx] >= fail_index[sq_ctx])) begin
          error($sformatf("ctx %0d job %0d started after its fault", sq_ctx, job_next[sq_ctx]));
        end
        if (int'(job_start_job.ctx) != sq_ctx || int'(job_start_job.seq) != job_next[sq_ctx] % 16 ||
            job_start_job.bank != job_start_job.seq[0] ||
            int'(job_start_job.epoch) != sq_epoch % 16 || job_start_job.mode != desc.mode ||
            sq_len != desc.len) begin
          error($sformatf(
                "ctx %0d job %0d: seq %0d epoch %0d len %0d mode %h, expected %0d %0d %0d %h",
                sq_ctx,
                job_next[sq_ctx],
                job_start_job.seq,
                job_start_job.epoch,
                sq_len,
                job_start_job.mode,
                job_next[sq_ctx] % 16,
                sq_epoch % 16,
                desc.len,
                desc.mode
                ));
        end
        if (desc.addr[11:4] + 8'(desc.beats - 1) < desc.addr[11:4]) begin
          cov_cross_checked++;
        end
        sq_desc = desc;
        job_next[sq_ctx]++;
        cov_jobs++;
        sq_beat  = 0;
        sq_phase = 3;
      end
      3: begin
        if (rng.chance(80)) begin
          hbuf_rd <= 1'b1;
          hbuf_rd_ctx <= CTX_W'(sq_ctx);
          hbuf_rd_beat <= HBUF_BEAT_W'(sq_beat);
          hbuf_reads.push_back('{due: cycle + 3,
                               data: block_word(sq_desc.addr + AXI_AW'(16 * sq_beat)),
                               beat: sq_beat});
          sq_beat++;
          if (sq_beat == sq_desc.beats) begin
            sq_phase = 4;
          end
        end
      end
      default: begin
        hbuf_free <= 1'b1;
        hbuf_free_ctx <= CTX_W'(sq_ctx);
        sq_wait  = rng.chance(20) ? int'(rng.below(60)) : int'(rng.below(4));
        sq_phase = 0;
      end
    endcase
  endtask

  // Faults, configuration apply and the reset flow
  task automatic control_contexts();
    int c;

    if (fault) begin
      c = int'(fault_ctx);
      if (state[c] == CTX_RESETTING || state[c] == CTX_DISABLED) begin
        error($sformatf("fault of ctx %0d reported in state %s", c, state[c].name()));
      end else if ((fault_cause & ~fault_expect[c]) != '0) begin
        error($sformatf("unexpected fault %b of ctx %0d", fault_cause, c));
      end else begin
        fault_seen[c] |= fault_cause;
        fault_reports[c]++;
        if (state[c] != CTX_FAULTED) begin
          ars_since_stop[c] = 0;
          state[c] = CTX_FAULTED;
          flow[c] = FLOW_FAULTED;
          flow_timer[c] = cycle + 20 + longint'(rng.below(200));
        end
      end
    end

    for (c = 0; c < NUM_CTX; c++) begin
      if (cfg_apply[c]) begin
        if (!cfg_pending_valid[c] || int'(ring_cons[c]) != ((pending_idx[c] + 1) & 'hffff)) begin
          error($sformatf(
                "ctx %0d applied a configuration at RING_CONS %0d, pending %0d at %0d",
                c,
                ring_cons[c],
                cfg_pending_valid[c],
                pending_idx[c]
                ));
        end
        active[c] = pending[c];
        pending_valid[c] = 1'b0;
        cov_apply++;
      end
      if (state[c] == CTX_RESETTING && job_valid[c]) begin
        error($sformatf("ctx %0d offers a job while resetting", c));
      end

      ctx_flush[c] <= 1'b0;
      case (flow[c])
        FLOW_FAULTED: begin
          if (cycle >= flow_timer[c]) begin
            if (fail_index[c] >= 0 && descs[c].size() > fail_index[c] &&
                descs[c][fail_index[c]].bad && int'(ring_cons[c]) != fail_index[c]) begin
              error($sformatf(
                    "ctx %0d RING_CONS %0d, bad descriptor at %0d", c, ring_cons[c], fail_index[c]
                    ));
            end
            state[c] = CTX_RESETTING;
            if (ars_since_stop[c] < 0) begin
              ars_since_stop[c] = 0;
            end
            epoch[c]++;
            flow[c] = FLOW_RESETTING;
            flow_timer[c] = cycle + 4;
          end
        end
        FLOW_RESETTING: begin
          if (ctx_busy[c]) begin
            flow_timer[c] = cycle + 2;
          end else if (cycle >= flow_timer[c]) begin
            if (bus_out[c] != 0) begin
              error($sformatf("ctx %0d idle with %0d reads on the bus", c, bus_out[c]));
            end
            ctx_flush[c] <= 1'b1;
            flow[c] = FLOW_FLUSHED;
          end
        end
        FLOW_FLUSHED: begin
          state[c] = CTX_DISABLED;
          prod[c] = 0;
          pending_valid[c] = 1'b0;
          flow[c] = FLOW_DISABLED;
          flow_timer[c] = cycle + 10;
        end
        FLOW_DISABLED: begin
          // RING_CONS is cleared at the end of the first DISABLED cycle
          if ((ring_cons[c] != '0 && cycle > flow_timer[c] - 9) || job_valid[c] || ctx_busy[c]
              ) begin
            error($sformatf("ctx %0d not clear after the flush", c));
          end
          if (cycle >= flow_timer[c]) begin
            phase[c]++;
            cov_resets++;
            start_phase(c);
            flow[c] = FLOW_NONE;
          end
        end
        default: begin
        end
      endcase
    end
  endtask

  // Descriptors, commits and the scenario events
  task automatic post_and_commit();
    for (int c = 0; c < NUM_CTX; c++) begin
      if (state[c] != CTX_RUNNING || flow[c] != FLOW_NONE) begin
        continue;
      end

      // Scenario events in the first phase
      if (phase[c] == 0) begin
        if (c == CTX_CHAN_ERR && job_next[c] == 3 && !arm_chan_err && fault_expect[c] == 0) begin
          arm_chan_err = 1'b1;
        end
        if (c == CTX_DESC_ERR && job_next[c] == 5 && !arm_desc_err && fault_expect[c] == 0) begin
          arm_desc_err = 1'b1;
        end
        if (c == CTX_RING_ERR && job_next[c] >= 6 && !ring_err_posted) begin
          ring_err_posted = 1'b1;
          fault_expect[c][FAULT_RING] = 1'b1;
          prod[c] = (posted[c] + ring_entries(c) + 1 + int'(rng.below(100))) & 'hffff;
          phase_left[c] = 0;
        end
      end
      if (c == CTX_RESET && phase[c] == RESET_PHASE && !reset_done && job_next[c] >= 2 &&
          bus_out[c] > 0) begin
        reset_done = 1'b1;
        phase_left[c] = 0;
        flow[c] = FLOW_FAULTED;
        flow_timer[c] = cycle;
        continue;
      end

      // Commit: new, or replacing one whose descriptor is not posted yet
      if (rng.chance(1) && (!pending_valid[c] || pending_idx[c] == prod[c])) begin
        pending[c] = random_mode();
        pending_valid[c] = 1'b1;
        pending_idx[c] = prod[c];
      end

      if (phase_left[c] > 0 && ring_used(c) < ring_entries(c) && rng.chance(30)) begin
        if (c == CTX_BAD_DESC && phase[c] == 0 && posted[c] == 7 && !bad_desc_posted) begin
          bad_desc_posted = 1'b1;
          fault_expect[c][FAULT_DESC] = 1'b1;
          fail_index[c] = posted[c];
          post_descriptor(c, 1'b1);
          phase_left[c] = 0;
        end else begin
          post_descriptor(c, 1'b0);
        end
      end
    end
  endtask

  // Read grants against AXI_LIMIT of the same cycle. A read that closed on
  // the bus in the last cycle still counts in this one.
  task automatic check_limits();
    for (int c = 0; c < NUM_CTX; c++) begin
      if (u_dut.u_axi_rd.o_req_grant[c] && granted[c] >= int'(axi_limit[c])) begin
        error($sformatf(
              "ctx %0d granted a read with %0d outstanding, AXI_LIMIT %0d",
              c,
              granted[c],
              axi_limit[c]
              ));
      end
      if (c == CTX_LIMIT_STEP && axi_limit[c] != 4'(AXI_TRACKERS)
          && u_dut.u_axi_rd.i_req_valid[c] && granted[c] >= int'(axi_limit[c])) begin
        cov_held_by_lower++;
        if (cycle == limit_step_at + 1) begin
          cov_lowered_request++;
        end
      end
      granted[c] += int'(u_dut.u_axi_rd.o_req_grant[c]) - closed_last[c];
      closed_last[c] = 0;
      if (granted[c] <= int'(axi_limit[c])) begin
        bus_limit[c] = int'(axi_limit[c]);
      end
    end
  endtask

  // AXI_LIMIT of one context goes down below its reads in flight, in a cycle
  // in which it asks for another one, and back up again
  task automatic step_limit();
    int c;
    int low;
    c = CTX_LIMIT_STEP;
    if (limit[c] == AXI_TRACKERS && granted[c] >= 2 && u_dut.u_axi_rd.i_req_valid[c]
        && !u_dut.u_axi_rd.o_req_grant[c] && cycle >= limit_step_at + 20) begin
      low = 1 + int'(rng.below(granted[c] - 1));
      limit[c] = low;
      axi_limit[c] <= 4'(low);
      limit_step_at = cycle;
      cov_lowered_below++;
    end else if (limit[c] != AXI_TRACKERS && cycle >= limit_step_at + 60) begin
      limit[c] = AXI_TRACKERS;
      axi_limit[c] <= 4'(AXI_TRACKERS);
      bus_limit[c]  = AXI_TRACKERS;
      limit_step_at = cycle;
    end
  endtask

  // Quiesce window
  task automatic run_quiesce();
    int total;
    if (quiesced && !quiesce) begin
      error("QUIESCED without QUIESCE");
    end
    if (quiesced) begin
      total = 0;
      foreach (bus_out[c]) begin
        total += bus_out[c];
      end
      if (total != 0 || m_arvalid) begin
        error($sformatf("QUIESCED with %0d reads outstanding", total));
      end
    end
    case (quiesce_phase)
      0: begin
        if (cycle == QUIESCE_START) begin
          quiesce <= 1'b1;
          quiesce_phase = 1;
          quiesce_timer = cycle + QUIESCE_LIMIT;
        end
      end
      1: begin
        if (quiesced) begin
          quiesce_phase = 2;
          quiesce_timer = cycle + QUIESCE_HOLD;
        end else if (cycle > quiesce_timer) begin
          error("QUIESCED never rose");
          quiesce <= 1'b0;
          quiesce_phase = 3;
        end
      end
      2: begin
        if (!quiesced) begin
          error("QUIESCED fell while QUIESCE was held");
        end
        if (cycle >= quiesce_timer) begin
          quiesce <= 1'b0;
          quiesce_phase = 3;
        end
      end
      default: begin
      end
    endcase
  endtask

  // Drive the context model onto the ports
  task automatic drive_contexts();
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_state[c] <= state[c];
      ctx_epoch[c] <= EPOCH_W'(epoch[c]);
      ring_prod[c] <= RING_IDX_W'(prod[c]);
      cfg_active[c] <= active[c];
      cfg_pending[c] <= pending[c];
      cfg_pending_valid[c] <= pending_valid[c];
      cfg_pending_idx[c] <= RING_IDX_W'(pending_idx[c]);
    end
  endtask

  function automatic bit finished();
    if (quiesce_phase != 3 || !reset_done || !ring_err_posted || !bad_desc_posted ||
        arm_chan_err || arm_desc_err || sq_phase != 0 || bursts.size() != 0) begin
      return 1'b0;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (flow[c] != FLOW_NONE || phase_left[c] != 0 || job_next[c] != posted[c] ||
          (fault_expect[c] != 0 && phase[c] == 0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic final_checks();
    for (int c = 0; c < NUM_CTX; c++) begin
      // Every context has one injected error at most, reported once
      if (fault_seen[c] != fault_expect[c] || fault_reports[c] > 1) begin
        error($sformatf(
              "ctx %0d faults %b in %0d reports, expected %b",
              c,
              fault_seen[c],
              fault_reports[c],
              fault_expect[c]
              ));
      end
    end
    if (!fault_expect[CTX_CHAN_ERR][FAULT_AXI] || !fault_expect[CTX_DESC_ERR][FAULT_AXI]) begin
      error("AXI error injection never happened");
    end
    if (cov_interleave == 0 || cov_out_of_order == 0 || cov_split == 0 || cov_cross_checked == 0 ||
        cov_mid_error == 0 || cov_limit_hit == 0 || cov_apply == 0 || cov_ring_wrap == 0 ||
        cov_trackers_full == 0 || cov_lowered_below == 0 || cov_lowered_request == 0) begin
      error("a coverage point was not reached");
    end
    $display("jobs %0d, beats %0d, interleaved %0d, out of order %0d, 4 KB splits %0d", cov_jobs,
             cov_beats, cov_interleave, cov_out_of_order, cov_split);
    $display("crossing blocks checked %0d, limit reached %0d, all trackers busy %0d",
             cov_cross_checked, cov_limit_hit, cov_trackers_full);
    $display("applies %0d, resets %0d, ring wraps %0d", cov_apply, cov_resets, cov_ring_wrap);
    $display(
        "limit lowered below the reads in flight %0d, requests held by it %0d, %0d of them in the first cycle",
        cov_lowered_below, cov_held_by_lower, cov_lowered_request);
  endtask

  initial begin
    rng = new(plusarg_seed(), 32'h0a81);
    errors = 0;
    cycle = 0;
    burst_order = 0;
    id_busy = '0;
    last_rid = -1;
    ar_wait = 1'b0;
    quiesce_phase = 0;
    arm_chan_err = 1'b0;
    arm_desc_err = 1'b0;
    bad_desc_posted = 1'b0;
    ring_err_posted = 1'b0;
    reset_done = 1'b0;
    sq_phase = 0;
    sq_wait = 0;
    rst_n = 1'b0;
    m_arready = 1'b0;
    m_rvalid = 1'b0;
    m_rdata = '0;
    m_rid = '0;
    m_rresp = '0;
    m_rlast = 1'b0;
    quiesce = 1'b0;
    qr_grant = 1'b0;
    qr_grant_ctx = '0;
    hbuf_rd = 1'b0;
    hbuf_rd_ctx = '0;
    hbuf_rd_beat = '0;
    hbuf_free = 1'b0;
    hbuf_free_ctx = '0;
    ctx_flush = '0;
    cov_interleave = 0;
    cov_out_of_order = 0;
    cov_split = 0;
    cov_cross_checked = 0;
    cov_mid_error = 0;
    cov_limit_hit = 0;
    cov_apply = 0;
    cov_jobs = 0;
    cov_beats = 0;
    cov_resets = 0;
    cov_ring_wrap = 0;
    cov_trackers_full = 0;
    cov_lowered_below = 0;
    cov_lowered_request = 0;
    cov_held_by_lower = 0;
    limit_step_at = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      ring_base[c] = ctx_region(c) + AXI_AW'(16 * rng.below(65536));
      ring_size[c] = 4'(1 + rng.below(5));
      limit[c] = 3 + int'(rng.below(AXI_TRACKERS - 2));
      axi_limit[c] = 4'(limit[c]);
      active[c] = random_mode();
      pending[c] = active[c];
      pending_valid[c] = 1'b0;
      pending_idx[c] = 0;
      epoch[c] = 0;
      phase[c] = 0;
      flow[c] = FLOW_NONE;
      bus_out[c] = 0;
      bus_out_max[c] = 0;
      fault_expect[c] = '0;
      fault_seen[c] = '0;
      fault_reports[c] = 0;
      state[c] = CTX_DISABLED;
      start_phase(c);
      state[c] = CTX_DISABLED;
      ctx_state[c] = CTX_DISABLED;
      ctx_epoch[c] = '0;
      ring_prod[c] = '0;
      cfg_active[c] = active[c];
      cfg_pending[c] = pending[c];
      cfg_pending_valid[c] = 1'b0;
      cfg_pending_idx[c] = '0;
    end
    // Limits of 1 and 2, and one context whose limit never binds. The reduced
    // build has too few contexts to fill every tracker with a limit of 1 among them.
    if (NUM_CTX > 4) begin
      limit[CTX_DESC_ERR] = 1;
      axi_limit[CTX_DESC_ERR] = 4'd1;
    end
    limit[NUM_CTX-1] = 2;
    axi_limit[NUM_CTX-1] = 4'd2;
    limit[CTX_RESET] = AXI_TRACKERS;
    axi_limit[CTX_RESET] = 4'(AXI_TRACKERS);
    limit[CTX_LIMIT_STEP] = AXI_TRACKERS;
    axi_limit[CTX_LIMIT_STEP] = 4'(AXI_TRACKERS);
    for (int c = 0; c < NUM_CTX; c++) begin
      granted[c] = 0;
      closed_last[c] = 0;
      bus_limit[c] = limit[c];
    end

    // Reset, checking that nothing is offered meanwhile. The bus outputs are
    // gated by the reset, the others are registers that clear at the first edge.
    for (int i = 0; i < 4; i++) begin
      @(posedge clk);
      if (m_arvalid || m_rready || (i > 0 && (job_valid != '0 || job_start || fault))) begin
        error("output active during reset");
      end
    end
    rst_n <= 1'b1;
    for (int c = 0; c < NUM_CTX; c++) begin
      state[c] = CTX_RUNNING;
    end
    drive_contexts();

    while (!finished() && cycle < TIMEOUT_CYCLES) begin
      @(posedge clk);
      cycle++;
      check_limits();
      monitor_ar();
      drive_r();
      step_limit();
      m_arready <= rng.chance(75);
      control_contexts();
      post_and_commit();
      consume_jobs();
      run_quiesce();
      drive_contexts();
    end

    if (cycle >= TIMEOUT_CYCLES) begin
      error("timeout");
      for (int c = 0; c < NUM_CTX; c++) begin
        $display("ctx %0d state %s flow %0d phase %0d posted %0d jobs %0d left %0d busy %0d", c,
                 state[c].name(), flow[c], phase[c], posted[c], job_next[c], phase_left[c],
                 ctx_busy[c]);
      end
    end
    final_checks();
    $display("tb_axi: %0d cycles, %0d errors", cycle, errors);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
      $fatal(1);
    end
    $finish;
  end

endmodule
