// jmd_sched_apri under random blocks, takes and a priori beats, checked by
// claim_sva
module tb_formal_claim
  import jmd_pkg::*;
(
    input  logic i_clk,
    output int   o_popped,
    output int   o_spec,
    output int   o_waited,
    output int   o_faulted
);

  localparam int LLRS_W = $clog2(LLR_PER_VEC + 1);
  localparam int BEATS_W = APR_LLRS_W - $clog2(LLR_PER_BEAT);
  localparam int HEAD_W = BEATS_W + 1;
  localparam int HOLD = (APR_RSV_PAGES + APR_SHARED_PAGES) * 2 * APR_PAGE_WORDS;

  logic                  rst_n;
  logic [           1:0] phase_r;

  // Blocks and contexts
  logic [ BLK_LEN_W-1:0] len_r         [NUM_CTX] [CHST_BANKS];
  logic [APR_LLRS_W-1:0] block_llrs_r  [NUM_CTX] [CHST_BANKS];
  logic [    LLRS_W-1:0] vector_llrs_r [NUM_CTX] [CHST_BANKS];
  logic [CHST_BANKS-1:0] flagged_r     [NUM_CTX];
  logic [CHST_BANKS-1:0] loading_r     [NUM_CTX];
  logic [CHST_BANKS-1:0] ready_r       [NUM_CTX];
  logic [   NUM_CTX-1:0] bank_r;
  logic [ BLK_LEN_W-1:0] pos_r         [NUM_CTX];
  logic [   BEATS_W-1:0] claimed_r     [NUM_CTX];
  logic [   NUM_CTX-1:0] runs_r;
  logic [   NUM_CTX-1:0] stopped_r;
  int                    quiet_r       [NUM_CTX];
  logic [   NUM_CTX-1:0] flush;
  logic [   NUM_CTX-1:0] ready_now;
  logic [   NUM_CTX-1:0] flagged_now;
  logic [    LLRS_W-1:0] llrs_now      [NUM_CTX];
  logic [   NUM_CTX-1:0] head_last;
  logic [   NUM_CTX-1:0] fits;

  // Loads
  logic                  load;
  logic [     CTX_W-1:0] load_ctx;
  logic                  load_bank;
  logic [ BLK_LEN_W-1:0] load_len;
  logic [    LLRS_W-1:0] load_llrs;
  logic                  load_flagged;

  // Picks
  logic [   NUM_CTX-1:0] ok;
  logic                  spec_ok;
  logic [   NUM_CTX-1:0] ok_sample_r;
  logic [   NUM_CTX-1:0] ready_sample_r;
  logic                  spec_valid_r;
  logic                  take_r;
  logic [     CTX_W-1:0] take_ctx_r;
  logic                  take_last_r;
  logic                  take_flagged_r;
  logic                  start;
  logic [     CTX_W-1:0] start_ctx;
  logic                  spec_go;

  // A priori stream
  logic [ APR_CNT_W-1:0] stored_r      [NUM_CTX];
  logic [ APR_CNT_W-1:0] released_r    [NUM_CTX];
  logic [    HEAD_W-1:0] head_beats_r  [NUM_CTX];
  logic [   NUM_CTX-1:0] end_valid_r;
  logic [APR_LLRS_W-1:0] end_llrs_r    [NUM_CTX];
  int                    beat_percent  [NUM_CTX];
  logic                  pop;
  logic [     CTX_W-1:0] pop_ctx;
  logic [   NUM_CTX-1:0] stop;
  logic                  fault;

  function automatic logic [BEATS_W-1:0] beats_of(logic [APR_LLRS_W-1:0] llrs);
    return BEATS_W'((int'(llrs) + LLR_PER_BEAT - 1) / LLR_PER_BEAT);
  endfunction

  tb_formal_reset u_reset (
      .i_clk  (i_clk),
      .o_rst_n(rst_n)
  );

  jmd_sched_apri u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_apr_stored   (stored_r),
      .i_apr_end_valid(end_valid_r),
      .i_apr_end_llrs (end_llrs_r),
      .o_apr_pop      (pop),
      .o_apr_pop_ctx  (pop_ctx),
      .i_load         (load),
      .i_load_ctx     (load_ctx),
      .i_load_bank    (load_bank),
      .i_load_len     (load_len),
      .i_load_llrs    (load_llrs),
      .i_flagged      (flagged_now),
      .i_bank         (bank_r),
      .i_llrs         (llrs_now),
      .i_last         (head_last),
      .o_ok           (ok),
      .i_spec_sample  (phase_r == 2'd2),
      .i_spec_ctx     (take_ctx_r),
      .i_spec_last    (head_last[take_ctx_r]),
      .o_spec_ok      (spec_ok),
      .i_start        (start),
      .i_start_ctx    (start_ctx),
      .i_start_last   (head_last[start_ctx]),
      .i_sample       (phase_r == 2'd1),
      .i_check        (ready_now & runs_r),
      .i_busy         ('0),
      .i_runs         (runs_r),
      .i_ctx_flush    (flush),
      .o_stop         (stop),
      .o_fault        (fault),
      .o_fault_ctx    ()
  );

  claim_sva u_sva (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_apr_stored   (stored_r),
      .i_apr_end_valid(end_valid_r),
      .i_apr_end_llrs (end_llrs_r),
      .i_apr_pop      (pop),
      .i_apr_pop_ctx  (pop_ctx),
      .i_load         (load),
      .i_load_ctx     (load_ctx),
      .i_load_bank    (load_bank),
      .i_load_len     (load_len),
      .i_load_llrs    (load_llrs),
      .i_flagged      (flagged_now),
      .i_bank         (bank_r),
      .i_llrs         (llrs_now),
      .i_start        (start),
      .i_start_ctx    (start_ctx),
      .i_start_last   (head_last[start_ctx]),
      .i_ctx_flush    (flush),
      .i_claim        (u_dut.claim_r)
  );

  always @(posedge i_clk) begin
    phase_r <= !rst_n ? 2'd0 : phase_r + 1'b1;
  end

  // Current block. A group is the block's last when at most 16 vectors are
  // left, and the others are full.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ready_now[c]   = ready_r[c][bank_r[c]];
      flagged_now[c] = flagged_r[c][bank_r[c]];
      llrs_now[c]    = vector_llrs_r[c][bank_r[c]];
      head_last[c]   = int'(pos_r[c]) + GROUP_MAX >= int'(len_r[c][bank_r[c]]);
      fits[c]        = head_last[c] || !flagged_now[c]
          || int'(claimed_r[c]) + int'(llrs_now[c]) <= int'(beats_of(block_llrs_r[c][bank_r[c]]));
    end
  end

  // Loads into a free bank, and the QR done some cycles later
  always_comb begin
    load = 1'b0;
    load_ctx = CTX_W'($urandom_range(NUM_CTX - 1));
    load_bank = 1'($urandom_range(1));
    load_len = BLK_LEN_W'($urandom_range(80, 1));
    load_llrs = LLRS_W'(2 * $urandom_range(NT_MAX, 1) * $urandom_range(3, 1));
    load_flagged = $urandom_range(3) != 0;
    if (rst_n && $urandom_range(7) == 0) begin
      load = !loading_r[load_ctx][load_bank] && !ready_r[load_ctx][load_bank];
    end
  end

  always @(posedge i_clk) begin
    if (load) begin
      len_r[load_ctx][load_bank] <= load_len;
      block_llrs_r[load_ctx][load_bank] <= APR_LLRS_W'(int'(load_len) * int'(load_llrs));
      vector_llrs_r[load_ctx][load_bank] <= load_llrs;
      flagged_r[load_ctx][load_bank] <= load_flagged;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!rst_n || flush[c]) begin
        loading_r[c] <= '0;
        ready_r[c]   <= '0;
        bank_r[c]    <= 1'b0;
        pos_r[c]     <= '0;
        claimed_r[c] <= '0;
      end else begin
        for (int b = 0; b < CHST_BANKS; b++) begin
          if (loading_r[c][b] && $urandom_range(15) == 0) begin
            loading_r[c][b] <= 1'b0;
            ready_r[c][b]   <= 1'b1;
          end
        end
        if (take_r && take_ctx_r == CTX_W'(c)) begin
          if (take_last_r) begin
            ready_r[c][bank_r[c]] <= 1'b0;
            bank_r[c]    <= !bank_r[c];
            pos_r[c]     <= '0;
            claimed_r[c] <= '0;
          end else begin
            pos_r[c] <= pos_r[c] + BLK_LEN_W'(GROUP_MAX);
            if (take_flagged_r) begin
              claimed_r[c] <= claimed_r[c] + BEATS_W'(llrs_now[c]);
            end
          end
        end
      end
      if (load && load_ctx == CTX_W'(c)) begin
        loading_r[c][load_bank] <= 1'b1;
      end
    end
  end

  // Contexts stop now and then, and on a fault, and are flushed a few cycles
  // later. They run again at least a frame after the flush.
  always @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!rst_n) begin
        runs_r[c]    <= 1'b0;
        stopped_r[c] <= 1'b1;
        quiet_r[c]   <= 0;
      end else if (runs_r[c]) begin
        if (stop[c] || $urandom_range(2999) == 0) begin
          runs_r[c]    <= 1'b0;
          stopped_r[c] <= 1'b1;
          quiet_r[c]   <= $urandom_range(3, 1);
        end
      end else if (flush[c]) begin
        stopped_r[c] <= 1'b0;
        quiet_r[c]   <= $urandom_range(40, FRAME);
      end else if (quiet_r[c] > 0) begin
        quiet_r[c] <= quiet_r[c] - 1;
      end else if (!stopped_r[c]) begin
        runs_r[c] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      flush[c] = rst_n && !runs_r[c] && stopped_r[c] && quiet_r[c] == 0;
    end
  end

  // Eligibility samples and starts as jmd_sched makes them
  always @(posedge i_clk) begin
    if (!rst_n) begin
      ok_sample_r    <= '0;
      ready_sample_r <= '0;
      spec_valid_r   <= 1'b0;
    end else begin
      if (phase_r == 2'd0) begin
        spec_valid_r <= take_r;
      end
      if (phase_r == 2'd1) begin
        ready_sample_r <= ready_now & ~flush;
        ok_sample_r <= ok & ready_now & ~flush & ~(spec_valid_r ? NUM_CTX'(1) << take_ctx_r : '0);
      end else begin
        ok_sample_r    <= ok_sample_r & ~flush;
        ready_sample_r <= ready_sample_r & ~flush;
      end
    end
  end

  always_comb begin
    logic [NUM_CTX-1:0] safe;
    int first;
    safe = ok_sample_r & runs_r & fits;
    spec_go = spec_valid_r && ready_sample_r[take_ctx_r] && spec_ok && runs_r[take_ctx_r]
        && fits[take_ctx_r] && $urandom_range(1) == 0;
    first = $urandom_range(NUM_CTX - 1);
    start_ctx = take_ctx_r;
    start = 1'b0;
    if (rst_n && phase_r == 2'd3 && $urandom_range(7) != 0) begin
      if (spec_go) begin
        start = 1'b1;
      end else begin
        for (int step = 0; step < NUM_CTX; step++) begin
          if (!start && safe[(first+step)%NUM_CTX]) begin
            start = 1'b1;
            start_ctx = CTX_W'((first + step) % NUM_CTX);
          end
        end
      end
    end
  end

  always @(posedge i_clk) begin
    take_r <= rst_n && start;
    if (start) begin
      take_ctx_r     <= start_ctx;
      take_last_r    <= head_last[start_ctx];
      take_flagged_r <= flagged_now[start_ctx];
    end
  end

  // A priori beats, their release by the read-out, and the block ends. The
  // decoder sends the length of the context's next flagged block, and now
  // and then a wrong one.
  always @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      logic                  beat;
      logic [    HEAD_W-1:0] head;
      logic [APR_LLRS_W-1:0] llrs;
      logic                  known;
      beat = $urandom_range(99) < beat_percent[c]
          && int'(APR_CNT_W'(stored_r[c] - released_r[c])) < HOLD;
      head = head_beats_r[c] + HEAD_W'(beat)
          - ((pop && pop_ctx == CTX_W'(c)) ? HEAD_W'(beats_of(end_llrs_r[c])) : '0);
      known = 1'b0;
      llrs = '0;
      for (int step = 0; step < CHST_BANKS; step++) begin
        logic b;
        b = bank_r[c] ^ 1'(step);
        if (!known && (loading_r[c][b] || ready_r[c][b]) && flagged_r[c][b]) begin
          known = 1'b1;
          llrs  = block_llrs_r[c][b];
        end
      end
      if ($urandom_range(63) == 0) begin
        llrs = llrs + APR_LLRS_W'($urandom_range(20, 1));
      end
      if ($urandom_range(255) == 0) begin
        beat_percent[c] <= 10 * $urandom_range(10, 1);
      end
      if (!rst_n || flush[c]) begin
        stored_r[c]     <= '0;
        released_r[c]   <= '0;
        head_beats_r[c] <= '0;
        end_valid_r[c]  <= 1'b0;
      end else begin
        stored_r[c] <= stored_r[c] + APR_CNT_W'(beat);
        if (released_r[c] != u_dut.claim_r[c] && $urandom_range(1) == 0) begin
          released_r[c] <= released_r[c] + 1'b1;
        end
        head_beats_r[c] <= head;
        if (!end_valid_r[c] || (pop && pop_ctx == CTX_W'(c))) begin
          end_valid_r[c] <= known && llrs != '0 && HEAD_W'(beats_of(llrs)) <= head;
          end_llrs_r[c]  <= llrs;
        end
      end
    end
  end

  // Coverage of the checks
  initial begin
    o_popped  = 0;
    o_spec    = 0;
    o_waited  = 0;
    o_faulted = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      beat_percent[c] = 50;
    end
  end

  always @(posedge i_clk) begin
    if (rst_n && pop) begin
      o_popped <= o_popped + 1;
    end
    if (rst_n && start && spec_go && flagged_now[start_ctx]) begin
      o_spec <= o_spec + 1;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (rst_n && phase_r == 2'd1 && ready_now[c] && flagged_now[c] && !ok[c] && !u_dut.bad[c]) begin
        o_waited <= o_waited + 1;
      end
    end
    if (rst_n && fault) begin
      o_faulted <= o_faulted + 1;
    end
  end

endmodule
