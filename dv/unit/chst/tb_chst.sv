// jmd_chst bank states, write holds and store contents under random traffic
module tb_chst;
  import jmd_pkg::*;

  timeunit 1ns; timeprecision 10ps;

  localparam int CYCLES = 200000;
  localparam int STORES = NUM_LEVELS + 2;
  localparam int BLOCK_MAX = 5;

  typedef struct {
    int ctx;
    int bank;
    bit last;
    int due;
  } read_t;

  typedef struct {
    int store;
    int half;
  } item_t;

  typedef struct {
    int ctx;
    int bank;
    int store;
    int half;
  } check_t;

  logic                        clk;
  logic                        rst_n;
  logic                        wr_valid;
  logic                        wr_ready;
  logic       [     LVL_W+1:0] wr_store;
  logic       [     CTX_W-1:0] wr_ctx;
  logic                        wr_bank;
  logic                        wr_half;
  logic       [ QH_HALF_W-1:0] wr_data;
  logic                        done;
  logic       [     CTX_W-1:0] done_ctx;
  logic                        done_bank;
  logic                        load;
  logic       [     CTX_W-1:0] load_ctx;
  logic                        load_bank;
  logic       [     SEQ_W-1:0] load_seq;
  logic       [ BLK_LEN_W-1:0] load_len;
  mode_t                       load_mode;
  logic                        drain;
  logic       [     CTX_W-1:0] drain_ctx;
  logic                        drain_bank;
  logic       [   NUM_CTX-1:0] ctx_flush;
  bank_info_t                  bank_info    [   NUM_CTX] [2];
  logic                        qh_rd;
  logic       [     CTX_W-1:0] qh_rd_ctx;
  logic                        qh_rd_bank;
  logic                        qh_rd_half;
  logic                        qh_rd_last;
  logic       [ QH_HALF_W-1:0] qh_rd_data;
  logic       [NUM_LEVELS-1:0] row_rd;
  logic       [     CTX_W-1:0] row_rd_ctx   [NUM_LEVELS];
  logic       [NUM_LEVELS-1:0] row_rd_bank;
  logic       [NUM_LEVELS-1:0] row_rd_last;
  r_row_t                      row_rd_data  [NUM_LEVELS];
  logic                        soft_rd;
  logic       [     CTX_W-1:0] soft_rd_ctx;
  logic                        soft_rd_bank;
  logic                        soft_rd_last;
  soft_par_t                   soft_rd_data;

  initial clk = 1'b0;
  always #1.25 clk = !clk;

  jmd_chst u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_wr_valid    (wr_valid),
      .o_wr_ready    (wr_ready),
      .i_wr_store    (wr_store),
      .i_wr_ctx      (wr_ctx),
      .i_wr_bank     (wr_bank),
      .i_wr_half     (wr_half),
      .i_wr_data     (wr_data),
      .i_done        (done),
      .i_done_ctx    (done_ctx),
      .i_done_bank   (done_bank),
      .i_load        (load),
      .i_load_ctx    (load_ctx),
      .i_load_bank   (load_bank),
      .i_load_seq    (load_seq),
      .i_load_len    (load_len),
      .i_load_mode   (load_mode),
      .i_drain       (drain),
      .i_drain_ctx   (drain_ctx),
      .i_drain_bank  (drain_bank),
      .i_ctx_flush   (ctx_flush),
      .o_bank_info   (bank_info),
      .i_qh_rd       (qh_rd),
      .i_qh_rd_ctx   (qh_rd_ctx),
      .i_qh_rd_bank  (qh_rd_bank),
      .i_qh_rd_half  (qh_rd_half),
      .i_qh_rd_last  (qh_rd_last),
      .o_qh_rd_data  (qh_rd_data),
      .i_row_rd      (row_rd),
      .i_row_rd_ctx  (row_rd_ctx),
      .i_row_rd_bank (row_rd_bank),
      .i_row_rd_last (row_rd_last),
      .o_row_rd_data (row_rd_data),
      .i_soft_rd     (soft_rd),
      .i_soft_rd_ctx (soft_rd_ctx),
      .i_soft_rd_bank(soft_rd_bank),
      .i_soft_rd_last(soft_rd_last),
      .o_soft_rd_data(soft_rd_data)
  );

  // Bank model
  bank_state_e                 state         [NUM_CTX] [      2];
  bit          [   STORES-1:0] released      [NUM_CTX] [      2];
  bank_info_t                  info          [NUM_CTX] [      2];
  logic        [QH_HALF_W-1:0] mem           [ STORES] [NUM_CTX] [2] [2];
  bit          [  NUM_CTX-1:0] written_ever  [ STORES] [      2] [2];

  // Stand-ins for jmd_sched, jmd_sqrd, the pipeline readers and jmd_ctx
  read_t                       reads         [ STORES] [      $];
  read_t                       drains        [      $];
  int                          last_read     [ STORES];
  bit                          qh_second;
  read_t                       qh_pending;
  int                          qr_seq        [NUM_CTX];
  int                          issue_seq     [NUM_CTX];
  int                          issued        [NUM_CTX];
  int                          last_issue;
  bit                          job_busy;
  int                          job_ctx;
  bit                          job_bank;
  item_t                       job_items     [      $];
  int                          job_done_at;
  int                          qh_taken_at;
  int                          wait_until;
  check_t                      checks_issue  [      $];
  check_t                      checks_data   [      $];
  int                          read_offset   [ STORES];

  logic        [QH_HALF_W-1:0] qh_held;
  bit                          qh_held_valid;
  int                          holds_checked;
  int                          cycle;
  int                          errors;
  int                          reads_checked;
  int                          writes_taken;
  int                          held_release;
  int                          held_read;
  int                          qh_write_waits;
  int                          drain_to_load;
  int                          drained_free;
  int                          flushes;
  int                          blocks;

  function automatic logic [255:0] noise();
    logic [255:0] bits;
    for (int w = 0; w < 8; w++) begin
      bits[32*w+:32] = $urandom;
    end
    return bits;
  endfunction

  function automatic logic [QH_HALF_W-1:0] wide_noise();
    logic [QH_HALF_W-1:0] bits;
    for (int w = 0; w < QH_HALF_W / 256; w++) begin
      bits[256*w+:256] = noise();
    end
    return bits;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'($urandom_range(32'(high - low)));
  endfunction

  function automatic void fail(string text);
    if (errors < 20) begin
      $display("FAIL chst: %s (cycle %0d)", text, cycle);
    end
    errors++;
  endfunction

  // What a row store gives back: only the columns above the diagonal
  function automatic r_row_t row_view(logic [$bits(r_row_t)-1:0] data, int stage);
    r_row_t row;
    row = r_row_t'(data);
    for (int j = 0; j <= NUM_LEVELS - 1 - stage; j++) begin
      row.u[j] = '0;
    end
    return row;
  endfunction

  function automatic bit store_read_now(int s);
    if (s == STORE_QH) begin
      return qh_rd;
    end else if (s == STORE_SOFT) begin
      return soft_rd;
    end
    return row_rd[s-1];
  endfunction

  function automatic bit ctx_idle(int c);
    if (job_busy && job_ctx == c) begin
      return 1'b0;
    end
    if (qh_second && qh_pending.ctx == c) begin
      return 1'b0;
    end
    for (int s = 0; s < STORES; s++) begin
      foreach (reads[s][i]) begin
        if (reads[s][i].ctx == c) begin
          return 1'b0;
        end
      end
    end
    foreach (drains[i]) begin
      if (drains[i].ctx == c) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Checks on the cycle that ends now
  task automatic check_cycle();
    bit qh_fresh;

    // Read data of the reads made one cycle earlier
    qh_fresh = 1'b0;
    while (checks_data.size() > 0) begin
      check_t ck;
      ck = checks_data.pop_front();
      if (ck.store == STORE_QH) begin
        qh_fresh = 1'b1;
        qh_held_valid = written_ever[ck.store][ck.bank][ck.half][ck.ctx];
        qh_held = mem[ck.store][ck.ctx][ck.bank][ck.half];
      end
      if (!written_ever[ck.store][ck.bank][ck.half][ck.ctx]) begin
        continue;
      end
      reads_checked++;
      if (ck.store == STORE_QH) begin
        if (qh_rd_data != mem[ck.store][ck.ctx][ck.bank][ck.half]) begin
          fail($sformatf("Q^H data of ctx %0d bank %0d half %0d", ck.ctx, ck.bank, ck.half));
        end
      end else if (ck.store == STORE_SOFT) begin
        if (soft_rd_data != soft_par_t'(mem[ck.store][ck.ctx][ck.bank][0][$bits(
                soft_par_t
            )-1:0])) begin
          fail($sformatf("soft data of ctx %0d bank %0d", ck.ctx, ck.bank));
        end
      end else begin
        if (row_rd_data[ck.store-1] != row_view(
                mem[ck.store][ck.ctx][ck.bank][0][$bits(r_row_t)-1:0], ck.store - 1
            )) begin
          fail($sformatf("row %0d data of ctx %0d bank %0d", ck.store - 1, ck.ctx, ck.bank));
        end
      end
    end

    // A Q^H write taken in the last cycle waits in the store for this read
    if (qh_rd && qh_taken_at == cycle - 1) begin
      qh_write_waits++;
    end

    // jmd_rot takes Q^H half 1 from the store output for three cycles
    if (!qh_fresh && qh_held_valid) begin
      holds_checked++;
      if (qh_rd_data != qh_held) begin
        fail("Q^H read data did not hold");
      end
    end

    // Bank information
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int b = 0; b < 2; b++) begin
        if (bank_info[c][b] != info[c][b]) begin
          fail($sformatf(
               "bank info of ctx %0d bank %0d: state %s, expected %s",
               c,
               b,
               bank_info[c][b].state.name(),
               info[c][b].state.name()
               ));
        end
      end
    end

    // Write hold
    if (wr_valid) begin
      int s;
      bit expect_ready;
      s = int'(wr_store);
      expect_ready = state[wr_ctx][wr_bank] == BANK_LOADING && released[wr_ctx][wr_bank][s] &&
          !store_read_now(s);
      if (wr_ready != expect_ready) begin
        fail($sformatf("o_wr_ready %0d, expected %0d (store %0d)", wr_ready, expect_ready, s));
      end
      if (!wr_ready && !released[wr_ctx][wr_bank][s]) begin
        held_release++;
      end
      if (!wr_ready && store_read_now(s)) begin
        held_read++;
      end
    end
  endtask

  // Model update with the events of the cycle that ends now
  task automatic update_model();
    bit [STORES-1:0] hit[NUM_CTX][2];

    for (int c = 0; c < NUM_CTX; c++) begin
      hit[c][0] = '0;
      hit[c][1] = '0;
    end
    if (qh_rd && qh_rd_last && qh_rd_half) begin
      hit[qh_rd_ctx][qh_rd_bank][STORE_QH] = 1'b1;
    end
    for (int s = 0; s < NUM_LEVELS; s++) begin
      if (row_rd[s] && row_rd_last[s]) begin
        hit[row_rd_ctx[s]][row_rd_bank[s]][1+s] = 1'b1;
      end
    end
    if (soft_rd && soft_rd_last) begin
      hit[soft_rd_ctx][soft_rd_bank][STORE_SOFT] = 1'b1;
    end

    if (wr_valid && wr_ready) begin
      int s;
      bit h;
      s = int'(wr_store);
      h = (s == STORE_QH) ? wr_half : 1'b0;
      mem[s][wr_ctx][wr_bank][h] = wr_data;
      written_ever[s][wr_bank][h][wr_ctx] = 1'b1;
      writes_taken++;
      if (s == STORE_QH) begin
        qh_taken_at = cycle;
      end
    end

    for (int c = 0; c < NUM_CTX; c++) begin
      for (int b = 0; b < 2; b++) begin
        bit              is_load;
        bit [STORES-1:0] now_released;
        is_load = load && load_ctx == CTX_W'(c) && load_bank == 1'(b);
        now_released = released[c][b] | hit[c][b];
        case (state[c][b])
          BANK_FREE: begin
            if (is_load) begin
              state[c][b] = BANK_LOADING;
            end
          end
          BANK_LOADING: begin
            if (done && done_ctx == CTX_W'(c) && done_bank == 1'(b)) begin
              state[c][b]  = BANK_READY;
              now_released = '0;
            end
          end
          BANK_READY: begin
            if (drain && drain_ctx == CTX_W'(c) && drain_bank == 1'(b)) begin
              state[c][b] = BANK_DRAINING;
            end
          end
          default: begin
            if (is_load) begin
              state[c][b] = BANK_LOADING;
              drain_to_load++;
            end else if (&now_released) begin
              state[c][b] = BANK_FREE;
              drained_free++;
            end
          end
        endcase
        if (is_load) begin
          info[c][b].seq  = load_seq;
          info[c][b].len  = load_len;
          info[c][b].mode = load_mode;
        end
        if (ctx_flush[c]) begin
          state[c][b]  = BANK_FREE;
          now_released = '1;
        end
        released[c][b]   = now_released;
        info[c][b].state = state[c][b];
      end
    end
  endtask

  // Next cycle's requests
  task automatic drive_next();
    bit next_qh_rd;
    bit next_soft_rd;
    bit [NUM_LEVELS-1:0] next_row_rd;
    int next_load_ctx;
    int next_drain_ctx;
    int next_done_ctx;
    bit job_new;

    next_load_ctx = -1;
    next_drain_ctx = -1;
    next_done_ctx = -1;
    job_new = 1'b0;

    // Readers, one read per store and frame, Q^H halves back to back
    next_qh_rd = 1'b0;
    next_soft_rd = 1'b0;
    next_row_rd = '0;
    for (int s = 0; s < STORES; s++) begin
      read_t rd;
      if (s == STORE_QH && qh_second) begin
        qh_rd <= 1'b1;
        qh_rd_ctx <= CTX_W'(qh_pending.ctx);
        qh_rd_bank <= 1'(qh_pending.bank);
        qh_rd_half <= 1'b1;
        qh_rd_last <= qh_pending.last;
        checks_issue.push_back('{qh_pending.ctx, qh_pending.bank, s, 1});
        qh_second  = 1'b0;
        next_qh_rd = 1'b1;
        continue;
      end
      if (reads[s].size() == 0 || reads[s][0].due > cycle + 1 || cycle + 1 - last_read[s] < 4) begin
        continue;
      end
      rd = reads[s].pop_front();
      last_read[s] = cycle + 1;
      checks_issue.push_back('{rd.ctx, rd.bank, s, 0});
      if (s == STORE_QH) begin
        qh_rd <= 1'b1;
        qh_rd_ctx <= CTX_W'(rd.ctx);
        qh_rd_bank <= 1'(rd.bank);
        qh_rd_half <= 1'b0;
        qh_rd_last <= 1'b0;
        qh_pending = rd;
        qh_second  = 1'b1;
        next_qh_rd = 1'b1;
      end else if (s == STORE_SOFT) begin
        soft_rd <= 1'b1;
        soft_rd_ctx <= CTX_W'(rd.ctx);
        soft_rd_bank <= 1'(rd.bank);
        soft_rd_last <= rd.last;
        next_soft_rd = 1'b1;
      end else begin
        next_row_rd[s-1] = 1'b1;
        row_rd_ctx[s-1]  <= CTX_W'(rd.ctx);
        row_rd_bank[s-1] <= 1'(rd.bank);
        row_rd_last[s-1] <= rd.last;
      end
    end
    if (!next_qh_rd) begin
      qh_rd <= 1'b0;
      qh_rd_ctx <= CTX_W'($urandom);
      qh_rd_last <= 1'($urandom);
    end
    if (!next_soft_rd) begin
      soft_rd <= 1'b0;
      soft_rd_last <= 1'($urandom);
    end
    row_rd <= next_row_rd;

    // Vector issue, one per frame, from a READY bank holding the next block
    if (cycle + 1 - last_issue >= 4 && $urandom_range(1) == 0) begin
      int order[$];
      for (int c = 0; c < NUM_CTX; c++) begin
        order.push_back(c);
      end
      order.shuffle();
      foreach (order[i]) begin
        int c;
        int b;
        c = order[i];
        b = issue_seq[c] % 2;
        if (state[c][b] == BANK_READY && int'(info[c][b].seq) == issue_seq[c] % (1 << SEQ_W)) begin
          bit last;
          issued[c]++;
          last = issued[c] == int'(info[c][b].len);
          for (int s = 0; s < STORES; s++) begin
            reads[s].push_back('{c, b, last, cycle + 1 + read_offset[s]});
          end
          last_issue = cycle + 1;
          if (last) begin
            drains.push_back('{c, b, 1'b0, cycle + 1 + pick(0, 12)});
            issue_seq[c]++;
            issued[c] = 0;
          end
          break;
        end
      end
    end

    // Drains
    drain <= 1'b0;
    if (drains.size() > 0 && drains[0].due <= cycle + 1) begin
      read_t dr;
      dr = drains.pop_front();
      next_drain_ctx = dr.ctx;
      drain <= 1'b1;
      drain_ctx <= CTX_W'(dr.ctx);
      drain_bank <= 1'(dr.bank);
    end

    // QR job: grant with a load, write every store in random order, then done
    load <= 1'b0;
    done <= 1'b0;
    if (!job_busy && cycle + 1 >= wait_until) begin
      int order[$];
      int draining[$];
      for (int c = 0; c < NUM_CTX; c++) begin
        if (state[c][qr_seq[c]%2] == BANK_DRAINING) begin
          draining.push_back(c);
        end else begin
          order.push_back(c);
        end
      end
      order.shuffle();
      draining.shuffle();
      // Loads into a draining bank half of the time, to exercise the holds
      if ($urandom_range(1) == 0) begin
        order = {draining, order};
      end else begin
        order = {order, draining};
      end
      foreach (order[i]) begin
        int c;
        bit b;
        c = order[i];
        b = qr_seq[c][0];
        if (qr_seq[c] - issue_seq[c] < 2 &&
            (state[c][b] == BANK_FREE || state[c][b] == BANK_DRAINING)) begin
          next_load_ctx = c;
          job_new = 1'b1;
          load <= 1'b1;
          load_ctx <= CTX_W'(c);
          load_bank <= 1'(b);
          load_seq <= SEQ_W'(qr_seq[c]);
          load_len <= BLK_LEN_W'(pick(1, BLOCK_MAX));
          load_mode <= mode_t'(noise());
          job_busy  = 1'b1;
          job_ctx   = c;
          job_bank  = 1'(b);
          job_items = {};
          for (int s = 0; s < STORES; s++) begin
            job_items.push_back('{s, 0});
          end
          job_items.push_back('{STORE_QH, 1});
          job_items.shuffle();
          job_done_at = -1;
          qr_seq[c]++;
          blocks++;
          break;
        end
      end
    end else if (job_busy) begin
      if (wr_valid && wr_ready) begin
        void'(job_items.pop_front());
        // A Q^H write lands up to three cycles after it is taken, and done
        // must not come before that
        if (job_items.size() == 0) begin
          job_done_at = cycle + 1 + pick(0, 3);
          if (job_done_at < qh_taken_at + 3) begin
            job_done_at = qh_taken_at + 3;
          end
        end
      end
      if (job_items.size() == 0 && job_done_at >= 0 && cycle + 1 >= job_done_at) begin
        next_done_ctx = job_ctx;
        done <= 1'b1;
        done_ctx <= CTX_W'(job_ctx);
        done_bank <= 1'(job_bank);
        job_busy   = 1'b0;
        wait_until = cycle + 1 + pick(1, 20);
      end
    end

    // Write request, held until taken, with idle cycles in between
    if (job_busy && !job_new && job_items.size() > 0 && !(wr_valid && !wr_ready) && $urandom_range(
            3
        ) != 0) begin
      wr_valid <= 1'b1;
      wr_store <= (LVL_W + 2)'(job_items[0].store);
      wr_ctx   <= CTX_W'(job_ctx);
      wr_bank  <= 1'(job_bank);
      wr_half  <= 1'(job_items[0].half);
      wr_data  <= wide_noise();
    end else if (!(wr_valid && !wr_ready && job_busy)) begin
      wr_valid <= 1'b0;
      wr_store <= (LVL_W + 2)'($urandom);
      wr_data  <= wide_noise();
    end

    // Flush of an idle context
    ctx_flush <= '0;
    if ($urandom_range(999) == 0) begin
      int c;
      c = pick(0, NUM_CTX - 1);
      if (ctx_idle(c) && c != next_load_ctx && c != next_drain_ctx && c != next_done_ctx) begin
        ctx_flush[c] <= 1'b1;
        qr_seq[c] = 0;
        issue_seq[c] = 0;
        issued[c] = 0;
        flushes++;
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    wr_valid = 1'b0;
    done = 1'b0;
    load = 1'b0;
    drain = 1'b0;
    ctx_flush = '0;
    qh_rd = 1'b0;
    row_rd = '0;
    soft_rd = 1'b0;
    wr_store = '0;
    wr_ctx = '0;
    wr_bank = 1'b0;
    wr_half = 1'b0;
    wr_data = '0;
    for (int s = 0; s < NUM_LEVELS; s++) begin
      row_rd_ctx[s] = '0;
    end
    cycle = 0;
    errors = 0;
    last_issue = -100;
    job_busy = 1'b0;
    qh_taken_at = -100;
    wait_until = 0;
    qh_second = 1'b0;
    qh_held_valid = 1'b0;
    holds_checked = 0;
    for (int s = 0; s < STORES; s++) begin
      last_read[s]   = -100;
      read_offset[s] = 4 + 3 * s;
      for (int b = 0; b < 2; b++) begin
        written_ever[s][b][0] = '0;
        written_ever[s][b][1] = '0;
      end
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      qr_seq[c] = 0;
      issue_seq[c] = 0;
      issued[c] = 0;
      for (int b = 0; b < 2; b++) begin
        state[c][b] = BANK_FREE;
        released[c][b] = '1;
        info[c][b] = '0;
      end
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    repeat (CYCLES) begin
      @(posedge clk);
      cycle++;
      check_cycle();
      update_model();
      checks_data  = checks_issue;
      checks_issue = {};
      drive_next();
    end

    $display("chst: %0d blocks, %0d flushes, %0d writes, %0d reads and %0d Q^H holds checked",
             blocks, flushes, writes_taken, reads_checked, holds_checked);
    $display("chst: held for release %0d, held for a read %0d, DRAINING to LOADING %0d, %s %0d",
             held_release, held_read, drain_to_load, "DRAINING to FREE", drained_free);
    $display("chst: %0d Q^H writes waited in the store for a read", qh_write_waits);
    if (errors == 0 && blocks > 100 && flushes > 0 && held_release > 0 && held_read > 0 &&
        drain_to_load > 0 && drained_free > 0 && reads_checked > 1000 &&
        holds_checked > 1000 && qh_write_waits > 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL chst: %0d errors or missing coverage", errors);
      $fatal(1);
    end
  end

endmodule
