// jmd_egress under random traffic, checked by egress_sva and by the
// immediate assertions of the proof harness, invariants included, on a copy
// of the unit. Groups are reserved as jmd_sched does it and their vectors
// follow later, whole and in issue order. A context reset bumps the epoch
// and ends in a flush.
module tb_formal_egress
  import jmd_pkg::*;
(
    input  logic i_clk,
    output int   o_freed,
    output int   o_flushed,
    output int   o_split
);

  localparam int SETTLE = 4;
  localparam int WORD_BYTES = EGR_WORD_W / LLR_W;
  localparam int LATENCY = 12;
  localparam int BUFFER_DEPTH = 4;
  localparam int SLOT_W = $clog2(EGR_PAGE_WORDS) + 1;
  localparam logic [SLOT_W-1:0] PAGE_END = SLOT_W'(EGR_PAGE_WORDS);

  typedef enum logic [1:0] {
    MODEL_RUNNING,
    MODEL_RESETTING,
    MODEL_FINISHING
  } model_e;

  typedef struct {
    int       due;
    vec_tag_t tag;
  } pending_t;

  logic                         rst_n;
  logic                         valid;
  soft_vec_t                    vec;
  logic      [             5:0] words_avail  [NUM_CTX];
  logic                         rsv;
  logic      [       CTX_W-1:0] rsv_ctx;
  logic      [             4:0] rsv_words;
  logic                         llr_tvalid;
  logic                         llr_tready;
  logic      [  LLR_DATA_W-1:0] llr_tdata;
  logic      [LLR_PER_BEAT-1:0] llr_tkeep;
  logic                         llr_tlast;
  logic      [       CTX_W-1:0] llr_tid;
  logic                         lcr_valid;
  logic      [       CTX_W-1:0] lcr_ctx;
  logic      [    CREDIT_W-1:0] lcr_count;
  logic                         lab_valid;
  logic      [       CTX_W-1:0] lab_ctx;
  logic      [             7:0] egr_rsv      [NUM_CTX];
  logic      [             7:0] egr_ceil     [NUM_CTX];
  logic      [     EPOCH_W-1:0] ctx_epoch    [NUM_CTX];
  logic      [     NUM_CTX-1:0] ctx_flush;
  logic      [     NUM_CTX-1:0] ctx_busy;
  logic                         stat_vec;
  logic      [       CTX_W-1:0] stat_vec_ctx;
  logic                         stat_blk;
  logic      [       CTX_W-1:0] stat_blk_ctx;
  logic                         unused;

  assign unused = ^{llr_tvalid, llr_tdata, llr_tkeep, llr_tlast, llr_tid, lab_valid, lab_ctx,
                    stat_vec, stat_vec_ctx, stat_blk, stat_blk_ctx};

  model_e                   model_r   [NUM_CTX];
  int                       settle_r  [NUM_CTX];
  pending_t                 vectors_q [      $];
  int                       cycle_r;
  int                       rsv_gap_r;
  int                       vec_gap_r;

  logic     [EGR_PAGES-1:0] in_flight;
  logic     [  NUM_CTX-1:0] reading;

  tb_formal_reset u_reset (
      .i_clk  (i_clk),
      .o_rst_n(rst_n)
  );

  jmd_egress u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_valid       (valid),
      .i_vec         (vec),
      .o_words_avail (words_avail),
      .i_rsv         (rsv),
      .i_rsv_ctx     (rsv_ctx),
      .i_rsv_words   (rsv_words),
      .o_llr_tvalid  (llr_tvalid),
      .i_llr_tready  (llr_tready),
      .o_llr_tdata   (llr_tdata),
      .o_llr_tkeep   (llr_tkeep),
      .o_llr_tlast   (llr_tlast),
      .o_llr_tid     (llr_tid),
      .i_lcr_valid   (lcr_valid),
      .i_lcr_ctx     (lcr_ctx),
      .i_lcr_count   (lcr_count),
      .o_lab_valid   (lab_valid),
      .o_lab_ctx     (lab_ctx),
      .i_egr_rsv     (egr_rsv),
      .i_egr_ceil    (egr_ceil),
      .i_ctx_epoch   (ctx_epoch),
      .i_ctx_flush   (ctx_flush),
      .o_ctx_busy    (ctx_busy),
      .o_stat_vec    (stat_vec),
      .o_stat_vec_ctx(stat_vec_ctx),
      .o_stat_blk    (stat_blk),
      .o_stat_blk_ctx(stat_blk_ctx)
  );

  // Pages whose last word is picked and not yet released
  always_comb begin
    in_flight = '0;
    if (u_dut.u_out.picked_r && u_dut.u_out.picked_slot_r == '1 &&
        (u_dut.u_out.picked_high_r || (u_dut.u_out.picked_low_r && u_dut.u_out.picked_meta_r[0]))) begin
      in_flight[u_dut.u_out.picked_page_r] = 1'b1;
    end
    for (int entry = 0; entry < BUFFER_DEPTH; entry++) begin
      logic [1:0] index;
      index = u_dut.u_out.head_r + 2'(entry);
      if (entry < int'(u_dut.u_out.count_r) && u_dut.u_out.buffer_r[index].release_word &&
          u_dut.u_out.buffer_r[index].slot == '1) begin
        in_flight[u_dut.u_out.buffer_r[index].page] = 1'b1;
      end
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      reading[ctx] = u_dut.u_chain.rd_slot_r[ctx] != PAGE_END;
    end
  end

  egress_props #(
      .CHAIN(1'b1)
  ) u_props (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_valid     (valid),
      .i_vec       (vec),
      .i_rsv       (rsv),
      .i_rsv_ctx   (rsv_ctx),
      .i_rsv_words (rsv_words),
      .i_llr_tready(llr_tready),
      .i_lcr_valid (lcr_valid),
      .i_lcr_ctx   (lcr_ctx),
      .i_lcr_count (lcr_count),
      .i_egr_rsv   (egr_rsv),
      .i_egr_ceil  (egr_ceil),
      .i_ctx_epoch (ctx_epoch),
      .i_ctx_flush (ctx_flush)
  );

  egress_sva u_sva (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_alloc     (u_dut.alloc),
      .i_alloc_page(u_dut.pool_page),
      .i_alloc_ctx (u_dut.alloc_ctx),
      .i_free      (u_dut.page_free),
      .i_free_page (u_dut.release_page),
      .i_free_ctx  (u_dut.release_ctx),
      .i_flush     (u_dut.finish),
      .i_flush_ctx (u_dut.finish_ctx),
      .i_in_flight (in_flight),
      .i_live      (u_dut.u_chain.rsv_valid_r),
      .i_reading   (reading),
      .i_rd_page   (u_dut.u_chain.rd_page_r),
      .i_last_page (u_dut.u_chain.rsv_page_r)
  );

  // Reserves of two pages and ceilings of up to four shared pages fit the
  // pool of the full build
  initial begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      egr_rsv[ctx]   = 8'(EGR_PAGES / NUM_CTX / 2);
      egr_ceil[ctx]  = 8'($urandom_range(4));
      ctx_epoch[ctx] = '0;
    end
  end

  // Context resets: the epoch moves on at once, the flush comes later, and
  // the context reserves again once the unit is no longer busy with it
  always @(posedge i_clk) begin
    ctx_flush <= '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (!rst_n) begin
        model_r[ctx]  <= MODEL_RUNNING;
        settle_r[ctx] <= 0;
      end else begin
        case (model_r[ctx])
          MODEL_RUNNING: begin
            if ($urandom_range(3999) == 0) begin
              model_r[ctx]   <= MODEL_RESETTING;
              settle_r[ctx]  <= $urandom_range(40);
              ctx_epoch[ctx] <= ctx_epoch[ctx] + 1'b1;
            end
          end
          MODEL_RESETTING: begin
            if (settle_r[ctx] != 0) begin
              settle_r[ctx] <= settle_r[ctx] - 1;
            end else begin
              model_r[ctx]   <= MODEL_FINISHING;
              settle_r[ctx]  <= SETTLE;
              ctx_flush[ctx] <= 1'b1;
            end
          end
          default: begin
            if (settle_r[ctx] != 0) begin
              settle_r[ctx] <= settle_r[ctx] - 1;
            end else if (!ctx_busy[ctx]) begin
              model_r[ctx] <= MODEL_RUNNING;
            end
          end
        endcase
      end
    end
  end

  // Reservations four cycles apart, each for one group that ends a block,
  // and its vectors four cycles apart after the latency of the pipeline
  always @(posedge i_clk) begin
    logic [CTX_W-1:0] ctx;
    int vectors;
    int llrs;
    int words;
    mod_e mod;
    logic [NT_W-1:0] nt;
    rsv <= 1'b0;
    valid <= 1'b0;
    cycle_r <= cycle_r + 1;
    if (!rst_n) begin
      rsv_gap_r <= 0;
      vec_gap_r <= 0;
      vectors_q.delete();
    end else begin
      rsv_gap_r <= rsv_gap_r + 1;
      vec_gap_r <= vec_gap_r + 1;
      if (vec_gap_r >= 3 && !valid && vectors_q.size() > 0 && vectors_q[0].due <= cycle_r &&
          $urandom_range(
              1
          ) == 0) begin
        valid   <= 1'b1;
        vec.tag <= vectors_q[0].tag;
        for (int llr = 0; llr < LLR_PER_VEC; llr++) begin
          vec.llr[llr] <= LLR_W'($urandom);
        end
        vec_gap_r <= 0;
        void'(vectors_q.pop_front());
      end

      ctx = CTX_W'($urandom_range(NUM_CTX - 1));
      mod = mod_e'($urandom_range(2));
      nt = NT_W'($urandom_range(NT_MAX, 1));
      llrs = int'(nt) * (mod == MOD_QPSK ? 2 : mod == MOD_QAM16 ? 4 : 6);
      vectors = $urandom_range(GROUP_MAX, 1);
      words = (vectors * llrs + WORD_BYTES - 1) / WORD_BYTES;
      while (vectors > 1 && (words > 31 || words > int'(words_avail[ctx]))) begin
        vectors = vectors - 1;
        words   = (vectors * llrs + WORD_BYTES - 1) / WORD_BYTES;
      end
      if (rsv_gap_r >= 3 && !rsv && model_r[ctx] == MODEL_RUNNING && !ctx_flush[ctx] &&
          words <= int'(words_avail[ctx]) && vectors_q.size() < 64 && $urandom_range(
              3
          ) == 0) begin
        rsv       <= 1'b1;
        rsv_ctx   <= ctx;
        rsv_words <= 5'(words);
        rsv_gap_r <= 0;
        for (int v = 0; v < vectors; v++) begin
          pending_t item;
          item.due           = cycle_r + LATENCY;
          item.tag           = '0;
          item.tag.ctx       = CTX_W'(ctx);
          item.tag.epoch     = ctx_epoch[ctx];
          item.tag.grp_first = v == 0;
          item.tag.grp_last  = v == vectors - 1;
          item.tag.blk_last  = v == vectors - 1;
          item.tag.nt        = nt;
          item.tag.mod       = mod;
          vectors_q.push_back(item);
        end
      end
    end
  end

  // Stream backpressure and credits, with no count near wrapping
  always @(posedge i_clk) begin
    logic [CTX_W-1:0] ctx;
    llr_tready <= $urandom_range(3) != 0;
    lcr_valid  <= 1'b0;
    ctx = CTX_W'($urandom_range(NUM_CTX - 1));
    if (rst_n && $urandom_range(7) == 0 && u_dut.u_out.credit_r[ctx] < 16'd64) begin
      lcr_valid <= 1'b1;
      lcr_ctx   <= ctx;
      lcr_count <= CREDIT_W'($urandom_range(8, 1));
    end
  end

  initial begin
    o_freed   = 0;
    o_flushed = 0;
    o_split   = 0;
    cycle_r   = 0;
  end

  // Coverage of the checks
  always @(posedge i_clk) begin
    if (rst_n && u_dut.page_free) begin
      o_freed <= o_freed + 1;
    end
    if (rst_n && u_dut.finish && u_dut.u_chain.rsv_valid_r[u_dut.finish_ctx]) begin
      o_flushed <= o_flushed + 1;
    end
    if (rst_n && u_dut.pick && u_dut.u_store.split_req[u_dut.pick_ctx]) begin
      o_split <= o_split + 1;
    end
  end

endmodule
