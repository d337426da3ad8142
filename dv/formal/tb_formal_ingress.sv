// jmd_ingress under random traffic, checked by ingress_sva and by the
// immediate assertions of the proof harness, invariants included, on a copy
// of the unit. Contexts are enabled, reset and flushed as jmd_ctx does it,
// groups are taken when they reach the head, and their vectors are read at
// most every four cycles.
module tb_formal_ingress
  import jmd_pkg::*;
(
    input  logic i_clk,
    output int   o_freed,
    output int   o_moved,
    output int   o_flushed,
    output int   o_drained
);

  localparam int SETTLE = 4;

  typedef enum logic [1:0] {
    MODEL_DISABLED,
    MODEL_RUNNING,
    MODEL_RESETTING,
    MODEL_FINISHING
  } model_e;

  logic                        rst_n;
  logic                        smp_tvalid;
  logic                        smp_tready;
  logic       [SMP_DATA_W-1:0] smp_tdata;
  logic       [     CTX_W-1:0] smp_tdest;
  logic       [           1:0] smp_tuser;
  logic                        smp_tlast;
  logic                        scr_valid;
  logic       [     CTX_W-1:0] scr_ctx;
  logic       [  CREDIT_W-1:0] scr_count;
  logic                        scr_clear;
  logic       [   NUM_CTX-1:0] grp_valid;
  grp_desc_t                   grp_desc     [NUM_CTX];
  logic                        grp_take;
  logic       [     CTX_W-1:0] grp_take_ctx;
  logic                        rd_valid;
  vec_tag_t                    rd_tag;
  logic                        vec_valid;
  vec_tag_t                    vec_tag;
  logic       [SMP_WORD_W-1:0] vec_data;
  ctx_state_e                  ctx_state    [NUM_CTX];
  logic       [   NUM_CTX-1:0] ctx_enable;
  logic       [   NUM_CTX-1:0] ctx_flush;
  logic       [   NUM_CTX-1:0] ctx_busy;
  logic       [           7:0] smp_ceil     [NUM_CTX];
  logic                        stat_drop;
  logic                        stat_proto;
  logic       [     CTX_W-1:0] stat_ctx;
  logic                        unused;

  assign unused = ^{smp_tready, scr_valid, scr_ctx, scr_count, scr_clear, vec_valid, vec_tag,
                    vec_data, stat_drop, stat_proto, stat_ctx};

  model_e               model_r        [NUM_CTX];
  int                   settle_r       [NUM_CTX];
  int                   taken_left_r   [NUM_CTX];
  logic                 beat_pending_r;
  logic   [  CTX_W-1:0] beat_ctx_r;
  logic   [NUM_CTX-1:0] block_open_r;
  int                   read_gap_r;
  int                   take_gap_r;

  tb_formal_reset u_reset (
      .i_clk  (i_clk),
      .o_rst_n(rst_n)
  );

  jmd_ingress u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_smp_tvalid  (smp_tvalid),
      .o_smp_tready  (smp_tready),
      .i_smp_tdata   (smp_tdata),
      .i_smp_tdest   (smp_tdest),
      .i_smp_tuser   (smp_tuser),
      .i_smp_tlast   (smp_tlast),
      .o_scr_valid   (scr_valid),
      .o_scr_ctx     (scr_ctx),
      .o_scr_count   (scr_count),
      .o_scr_clear   (scr_clear),
      .o_grp_valid   (grp_valid),
      .o_grp_desc    (grp_desc),
      .i_grp_take    (grp_take),
      .i_grp_take_ctx(grp_take_ctx),
      .i_rd_valid    (rd_valid),
      .i_rd_tag      (rd_tag),
      .o_vec_valid   (vec_valid),
      .o_vec_tag     (vec_tag),
      .o_vec_data    (vec_data),
      .i_ctx_state   (ctx_state),
      .i_ctx_enable  (ctx_enable),
      .i_ctx_flush   (ctx_flush),
      .o_ctx_busy    (ctx_busy),
      .i_smp_ceil    (smp_ceil),
      .o_stat_drop   (stat_drop),
      .o_stat_proto  (stat_proto),
      .o_stat_ctx    (stat_ctx)
  );

  ingress_props #(
      .CHAIN(1'b1)
  ) u_props (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_smp_tvalid  (smp_tvalid),
      .i_smp_tdata   (smp_tdata),
      .i_smp_tdest   (smp_tdest),
      .i_smp_tuser   (smp_tuser),
      .i_smp_tlast   (smp_tlast),
      .i_grp_take    (grp_take),
      .i_grp_take_ctx(grp_take_ctx),
      .i_rd_valid    (rd_valid),
      .i_rd_tag      (rd_tag),
      .i_ctx_state   (ctx_state),
      .i_ctx_enable  (ctx_enable),
      .i_ctx_flush   (ctx_flush),
      .i_smp_ceil    (smp_ceil)
  );

  ingress_sva u_sva (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_alloc          (u_dut.alloc),
      .i_alloc_page     (u_dut.pool_page),
      .i_alloc_ctx      (u_dut.vec_ctx),
      .i_free           (u_dut.page_free),
      .i_free_page      (u_dut.page_free_page),
      .i_free_ctx       (u_dut.page_free_ctx),
      .i_flush          (u_dut.pool_flush),
      .i_flush_ctx      (u_dut.pool_flush_ctx),
      .i_store          (u_dut.store),
      .i_store_ctx      (u_dut.vec_ctx),
      .i_read           (rd_valid),
      .i_read_ctx       (rd_tag.ctx),
      .i_ctx_flush      (ctx_flush),
      .i_flush_wait     (u_dut.flush_wait_r),
      .i_free_valid     (u_dut.free_valid_r),
      .i_free_stage_ctx (u_dut.free_ctx_r),
      .i_free_stage_page(u_dut.free_page_r),
      .i_wr_valid       (u_dut.wr_valid_r),
      .i_wr_page        (u_dut.wr_page_r),
      .i_rd_page        (u_dut.rd_page_r)
  );

  initial begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      smp_ceil[ctx] = 8'($urandom_range(8));
    end
  end

  // Contexts as jmd_ctx runs them: enable from DISABLED, a reset that ends
  // in a flush, and DISABLED again once the unit is no longer busy
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      case (model_r[ctx])
        MODEL_RUNNING: ctx_state[ctx] = CTX_RUNNING;
        MODEL_RESETTING, MODEL_FINISHING: ctx_state[ctx] = CTX_RESETTING;
        default: ctx_state[ctx] = CTX_DISABLED;
      endcase
    end
  end

  always @(posedge i_clk) begin
    ctx_enable <= '0;
    ctx_flush  <= '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (!rst_n) begin
        model_r[ctx]  <= MODEL_DISABLED;
        settle_r[ctx] <= 0;
      end else begin
        case (model_r[ctx])
          MODEL_DISABLED: begin
            if ($urandom_range(63) == 0) begin
              model_r[ctx]    <= MODEL_RUNNING;
              ctx_enable[ctx] <= 1'b1;
            end
          end
          MODEL_RUNNING: begin
            if ($urandom_range(2999) == 0) begin
              model_r[ctx]  <= MODEL_RESETTING;
              settle_r[ctx] <= $urandom_range(20);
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
              model_r[ctx] <= MODEL_DISABLED;
            end
          end
        endcase
      end
    end
  end

  // Sample beats in pairs, now and then broken by a protocol error
  always @(posedge i_clk) begin
    logic [CTX_W-1:0] dest;
    logic             first;
    smp_tvalid <= 1'b0;
    if (!rst_n) begin
      beat_pending_r <= 1'b0;
      block_open_r   <= '0;
    end else if ($urandom_range(3) != 0) begin
      first = !beat_pending_r || $urandom_range(199) == 0;
      dest = (first || $urandom_range(199) == 0) ? CTX_W'($urandom_range(NUM_CTX - 1)) : beat_ctx_r;
      smp_tvalid <= 1'b1;
      smp_tdest <= dest;
      smp_tdata <= {SMP_DATA_W / 32{$urandom}};
      smp_tlast <= !first && $urandom_range(19) == 0;
      smp_tuser <= {first, !block_open_r[dest]};
      beat_pending_r <= first;
      beat_ctx_r <= dest;
      if (!first) begin
        block_open_r[dest] <= 1'b1;
      end
    end
    if (smp_tvalid && smp_tlast) begin
      block_open_r[smp_tdest] <= 1'b0;
    end
  end

  // Takes of head groups, two cycles apart, and reads of taken vectors, four
  // cycles apart. A flush clears what the scheduler holds of the context. A
  // head of length 0 is an empty block, which jmd_sched never takes.
  always @(posedge i_clk) begin
    logic [CTX_W-1:0] ctx;
    grp_take <= 1'b0;
    rd_valid <= 1'b0;
    if (!rst_n) begin
      read_gap_r <= 0;
      take_gap_r <= 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        taken_left_r[c] <= 0;
      end
    end else begin
      read_gap_r <= read_gap_r + 1;
      take_gap_r <= take_gap_r + 1;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_flush[c]) begin
          taken_left_r[c] <= 0;
        end
      end
      if (grp_take && !ctx_flush[grp_take_ctx]) begin
        taken_left_r[grp_take_ctx] <= taken_left_r[grp_take_ctx] + int'(grp_desc[grp_take_ctx].len);
      end
      if (rd_valid && !ctx_flush[rd_tag.ctx]) begin
        taken_left_r[rd_tag.ctx] <= taken_left_r[rd_tag.ctx] - 1;
      end

      ctx = CTX_W'($urandom_range(NUM_CTX - 1));
      if (take_gap_r >= 1 && !grp_take && grp_valid[ctx] && grp_desc[ctx].len != '0 &&
          !ctx_flush[ctx] && $urandom_range(
              3
          ) == 0) begin
        grp_take     <= 1'b1;
        grp_take_ctx <= ctx;
        take_gap_r   <= 0;
      end

      ctx = CTX_W'($urandom_range(NUM_CTX - 1));
      if (read_gap_r >= 3 && !rd_valid && !ctx_flush[ctx] && $urandom_range(
              3
          ) != 0 && taken_left_r[ctx] - int'(rd_valid && rd_tag.ctx == ctx) > 0) begin
        rd_valid   <= 1'b1;
        rd_tag     <= '0;
        rd_tag.ctx <= ctx;
        read_gap_r <= 0;
      end
    end
  end

  initial begin
    o_freed   = 0;
    o_moved   = 0;
    o_flushed = 0;
    o_drained = 0;
  end

  // Coverage of the checks
  always @(posedge i_clk) begin
    if (rst_n && u_dut.page_free) begin
      o_freed <= o_freed + 1;
    end
    if (rst_n && u_dut.rd_cross && u_dut.rd_moved) begin
      o_moved <= o_moved + 1;
    end
    if (rst_n && u_dut.pool_flush && u_sva.owned_count[u_dut.pool_flush_ctx] > 1) begin
      o_flushed <= o_flushed + 1;
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (rst_n && u_sva.unread_r[ctx] == '0 && !u_sva.free_pending[ctx] &&
          !u_dut.flush_wait_r[ctx] && u_sva.owned_count[ctx] == 1) begin
        o_drained <= o_drained + 1;
      end
    end
  end

endmodule
