// jmd_ctx testbench: random commands, faults, busy flags and statistics

// Helpers take int arguments of which only the low bits select a context
/* verilator lint_off UNUSEDSIGNAL */
module tb_ctx;
  import jmd_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int N = NUM_CTX;
  localparam int CYCLES = 300000;
  localparam int NUM_STATS = 7;
  localparam int LIVENESS = 16;
  localparam int LEN_ERR = 3;
  localparam int APRI_ERR = 4;

  // Statistics events and the counter each one counts in: VEC, BLK, DROP,
  // PROTO, QR, APR_DROP, and APR_LEN from the scheduler and from jmd_apri
  localparam int NUM_EVENTS = 8;
  localparam int EVENT_STAT[NUM_EVENTS] = '{0, 1, 2, 3, 4, 5, 6, 6};

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // DUT ports
  logic [N-1:0] cmd_enable;
  logic [N-1:0] cmd_drain;
  logic [N-1:0] cmd_reset;
  logic fault;
  logic [CTX_W-1:0] fault_ctx;
  logic [3:0] fault_cause;
  logic len_fault;
  logic [CTX_W-1:0] len_fault_ctx;
  logic apr_fault;
  logic [CTX_W-1:0] apr_fault_ctx;
  logic apr_end_fault;
  logic [CTX_W-1:0] apr_end_fault_ctx;
  logic [N-1:0] busy_jobq;
  logic [N-1:0] busy_sqrd;
  logic [N-1:0] busy_sched;
  logic [N-1:0] busy_ingress;
  logic [N-1:0] busy_egress;
  logic [N-1:0] busy_apri;
  bank_info_t bank_info[N][2];
  logic issue;
  logic [CTX_W-1:0] issue_ctx;
  logic retire;
  logic [CTX_W-1:0] retire_ctx;
  ctx_state_e ctx_state[N];
  logic [EPOCH_W-1:0] ctx_epoch[N];
  logic [EPOCH_W-1:0] state_epoch[N];
  logic [N-1:0] ctx_enable;
  logic [N-1:0] ctx_flush;
  logic [4:0] cause[N];
  logic [N-1:0] evt_fault;
  logic [N-1:0] evt_reset_done;
  logic [N-1:0] evt_drain_done;
  logic stat_drop;
  logic stat_proto;
  logic [CTX_W-1:0] stat_ctx;
  logic stat_vec;
  logic [CTX_W-1:0] stat_vec_ctx;
  logic stat_blk;
  logic [CTX_W-1:0] stat_blk_ctx;
  logic stat_qr;
  logic [CTX_W-1:0] stat_qr_ctx;
  logic stat_apr_drop;
  logic [CTX_W-1:0] stat_apr_ctx;
  logic [N-1:0] stat_clr;
  logic [31:0] stat[N][NUM_STATS];

  jmd_ctx u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cmd_enable       (cmd_enable),
      .i_cmd_drain        (cmd_drain),
      .i_cmd_reset        (cmd_reset),
      .i_fault            (fault),
      .i_fault_ctx        (fault_ctx),
      .i_fault_cause      (fault_cause),
      .i_len_fault        (len_fault),
      .i_len_fault_ctx    (len_fault_ctx),
      .i_apr_fault        (apr_fault),
      .i_apr_fault_ctx    (apr_fault_ctx),
      .i_apr_end_fault    (apr_end_fault),
      .i_apr_end_fault_ctx(apr_end_fault_ctx),
      .i_busy_jobq        (busy_jobq),
      .i_busy_sqrd        (busy_sqrd),
      .i_busy_sched       (busy_sched),
      .i_busy_ingress     (busy_ingress),
      .i_busy_egress      (busy_egress),
      .i_busy_apri        (busy_apri),
      .i_bank_info        (bank_info),
      .i_issue            (issue),
      .i_issue_ctx        (issue_ctx),
      .i_retire           (retire),
      .i_retire_ctx       (retire_ctx),
      .o_ctx_state        (ctx_state),
      .o_ctx_epoch        (ctx_epoch),
      .o_state_epoch      (state_epoch),
      .o_ctx_enable       (ctx_enable),
      .o_ctx_flush        (ctx_flush),
      .o_fault_cause      (cause),
      .o_evt_fault        (evt_fault),
      .o_evt_reset_done   (evt_reset_done),
      .o_evt_drain_done   (evt_drain_done),
      .i_stat_drop        (stat_drop),
      .i_stat_proto       (stat_proto),
      .i_stat_ctx         (stat_ctx),
      .i_stat_vec         (stat_vec),
      .i_stat_vec_ctx     (stat_vec_ctx),
      .i_stat_blk         (stat_blk),
      .i_stat_blk_ctx     (stat_blk_ctx),
      .i_stat_qr          (stat_qr),
      .i_stat_qr_ctx      (stat_qr_ctx),
      .i_stat_apr_drop    (stat_apr_drop),
      .i_stat_apr_ctx     (stat_apr_ctx),
      .i_stat_clr         (stat_clr),
      .o_stat             (stat)
  );

  // Random numbers (xorshift64*)
  bit [63:0] rng_state;

  function automatic int unsigned rand_below(int unsigned limit);
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return int'((rng_state * 64'h2545f4914f6cdd1d) >> 33) % limit;
  endfunction

  function automatic bit chance(int unsigned per_mille);
    return rand_below(1000) < per_mille;
  endfunction

  int errors;
  int cycle;

  task automatic error(string text);
    if (errors < 30) begin
      $display("ERROR cycle %0d: %s", cycle, text);
    end
    errors++;
  endtask

  // Inputs of the previous cycle and outputs seen then
  typedef struct {
    bit enable;
    bit drain;
    bit reset;
    bit [4:0] fault_bits;
    bit work_idle;
    bit banks_free;
    bit units_idle;
    ctx_state_e state;
    bit [EPOCH_W-1:0] epoch;
    bit [EPOCH_W-1:0] state_epoch;
    bit [4:0] cause;
    bit apri_only;
  } ctx_view_t;

  ctx_view_t prev[N];
  int in_flight[N];
  bit flushed[N];
  int idle_for[N];
  int busy_hold[N];
  longint model_stat[N][NUM_STATS];
  typedef struct {
    bit valid[NUM_EVENTS];
    int ctx[NUM_EVENTS];
    bit [N-1:0] clr;
  } stat_event_t;
  stat_event_t stat_pipe[$];

  // Coverage of the interesting cases
  int cov_enable;
  int cov_drain_done;
  int cov_reset_done;
  int cov_fault;
  int cov_accumulate;
  int cov_reset_wins;
  int cov_reset_disabled;
  int cov_clear_wins;
  int cov_reset_again;
  int cov_reset_held;
  int cov_cause_cleared;
  int cov_apri_fault;
  int cov_len_twice;
  int cov_apri_held;

  // Checks on the state each context shows now against last cycle's inputs
  task automatic check();
    for (int c = 0; c < N; c++) begin
      ctx_view_t p;
      bit runs;
      bit fault_go;
      bit finishing;
      p = prev[c];
      runs = p.state == CTX_RUNNING || p.state == CTX_DRAINING;
      fault_go = p.fault_bits != '0 && runs && !(p.reset && p.state != CTX_RESETTING);
      finishing = p.state == CTX_RESETTING || p.state == CTX_DRAINING;

      // Commands that apply must take effect, and nothing else may move
      if (p.reset && p.state != CTX_RESETTING) begin
        if (ctx_state[c] != CTX_RESETTING || ctx_epoch[c] != p.epoch + 1'b1) begin
          error($sformatf(
                "context %0d reset from %s gave %s epoch %0d",
                c,
                p.state.name(),
                ctx_state[c].name(),
                ctx_epoch[c]
                ));
        end
        if (p.fault_bits != '0 && runs) begin
          cov_reset_wins++;
        end
        if (p.state == CTX_DISABLED) begin
          cov_reset_disabled++;
        end
      end else begin
        // A RESET while RESETTING keeps the reset going, and one in its last
        // cycle holds the context RESETTING for one more cycle
        if (p.reset) begin
          cov_reset_again++;
          if (flushed[c] && p.units_idle) begin
            cov_reset_held++;
          end
          if (ctx_state[c] != CTX_RESETTING) begin
            error($sformatf("context %0d RESET while RESETTING left it %s", c, ctx_state[c].name()));
          end
        end
        if (ctx_epoch[c] != p.epoch) begin
          error($sformatf("context %0d epoch changed without a reset", c));
        end
        if (fault_go) begin
          if (ctx_state[c] != CTX_FAULTED) begin
            error($sformatf("context %0d fault left it %s", c, ctx_state[c].name()));
          end
        end else if (p.drain && p.state == CTX_RUNNING) begin
          if (ctx_state[c] != CTX_DRAINING) begin
            error($sformatf("context %0d drain left it %s", c, ctx_state[c].name()));
          end
        end else if (p.enable && p.state == CTX_DISABLED) begin
          if (ctx_state[c] != CTX_RUNNING) begin
            error($sformatf("context %0d enable left it %s", c, ctx_state[c].name()));
          end
        end else if (ctx_state[c] != p.state) begin
          if (!(finishing && ctx_state[c] == CTX_DISABLED)) begin
            error(
                $sformatf(
                "context %0d moved from %s to %s on its own", c, p.state.name(), ctx_state[c].name()
                ));
          end else if (!flushed[c] || !p.units_idle) begin
            error($sformatf("context %0d finished without a flush or with busy units", c));
          end
        end
      end

      // Every RESET moves the epoch of CTX_STATE
      if (state_epoch[c] != p.state_epoch + EPOCH_W'(p.reset)) begin
        error($sformatf("context %0d CTX_STATE epoch %0d after %0d with RESET %0b", c, state_epoch[c],
                        p.state_epoch, p.reset));
      end

      // Pulses
      if (ctx_enable[c] != (p.state == CTX_DISABLED && ctx_state[c] == CTX_RUNNING)) begin
        error($sformatf("context %0d enable pulse %0b", c, ctx_enable[c]));
      end
      cov_enable += int'(ctx_enable[c]);
      if (evt_fault[c] != (runs && ctx_state[c] == CTX_FAULTED)) begin
        error($sformatf("context %0d fault event %0b", c, evt_fault[c]));
      end
      cov_fault += int'(evt_fault[c]);
      if (evt_reset_done[c] != (p.state == CTX_RESETTING && ctx_state[c] == CTX_DISABLED)) begin
        error($sformatf("context %0d reset event %0b", c, evt_reset_done[c]));
      end
      cov_reset_done += int'(evt_reset_done[c]);
      if (evt_drain_done[c] != (p.state == CTX_DRAINING && ctx_state[c] == CTX_DISABLED)) begin
        error($sformatf("context %0d drain event %0b", c, evt_drain_done[c]));
      end
      cov_drain_done += int'(evt_drain_done[c]);

      // Flush: once per finish, only when the context's work is done
      if (flushed[c] && finishing && ctx_state[c] == p.state && p.apri_only) begin
        cov_apri_held++;
      end
      if (ctx_flush[c]) begin
        if (!finishing || flushed[c]) begin
          error($sformatf(
                "context %0d flush in %s (already flushed %0b)", c, p.state.name(), flushed[c]));
        end
        if (!p.work_idle || (p.state == CTX_DRAINING && !p.banks_free)) begin
          error($sformatf("context %0d flushed with work left", c));
        end
        flushed[c] = 1'b1;
      end
      if (ctx_state[c] == CTX_RESETTING && p.state != CTX_RESETTING
          || ctx_state[c] == CTX_DRAINING && p.state != CTX_DRAINING
          || ctx_state[c] == CTX_DISABLED) begin
        flushed[c] = 1'b0;
      end

      // Cause bits accumulate while running, draining or faulted, and are
      // kept until the context returns to DISABLED
      begin
        bit [4:0] want;
        want = p.cause;
        if (!(p.reset && p.state != CTX_RESETTING) && (runs || p.state == CTX_FAULTED)) begin
          want = want | p.fault_bits;
          if (p.fault_bits[APRI_ERR]) begin
            cov_apri_fault++;
          end
          if (p.state == CTX_FAULTED && p.fault_bits != '0) begin
            cov_accumulate++;
          end
        end
        if (finishing && ctx_state[c] == CTX_DISABLED) begin
          if (p.cause != '0) begin
            cov_cause_cleared++;
          end
          want = '0;
        end
        if (cause[c] != want) begin
          error($sformatf("context %0d cause %b, expected %b", c, cause[c], want));
        end
      end

      // A finish whose conditions hold must complete within a few cycles
      if (finishing && ctx_state[c] == p.state && p.work_idle && p.units_idle
          && (p.state == CTX_RESETTING || p.banks_free)) begin
        idle_for[c]++;
        if (idle_for[c] > LIVENESS) begin
          error($sformatf("context %0d stuck in %s", c, p.state.name()));
          idle_for[c] = 0;
        end
      end else begin
        idle_for[c] = 0;
      end
    end

    // Statistics show the events of two cycles ago and the clear of the
    // last cycle, which wins
    while (stat_pipe.size() > 1) begin
      stat_event_t e;
      bit [N-1:0] clr;
      e   = stat_pipe.pop_front();
      clr = stat_pipe[0].clr;
      for (int c = 0; c < N; c++) begin
        for (int k = 0; k < NUM_STATS; k++) begin
          if (clr[c]) begin
            model_stat[c][k] = 0;
          end
        end
        for (int v = 0; v < NUM_EVENTS; v++) begin
          if (e.valid[v] && e.ctx[v] == c) begin
            if (clr[c]) begin
              cov_clear_wins++;
            end else begin
              model_stat[c][EVENT_STAT[v]] = (model_stat[c][EVENT_STAT[v]] + 1) & 64'hffff_ffff;
            end
          end
        end
      end
    end
    begin
      for (int c = 0; c < N; c++) begin
        for (int k = 0; k < NUM_STATS; k++) begin
          if (longint'(stat[c][k]) != model_stat[c][k]) begin
            error($sformatf(
                  "context %0d counter %0d reads %0d, expected %0d",
                  c,
                  k,
                  stat[c][k],
                  model_stat[c][k]
                  ));
          end
        end
      end
    end
  endtask

  // New inputs for this cycle
  task automatic drive(int phase);
    stat_event_t e;
    int command_rate;
    command_rate = phase == 0 ? 20 : 4;
    fault = 1'b0;
    len_fault = 1'b0;
    fault_ctx = '0;
    len_fault_ctx = '0;
    apr_fault = 1'b0;
    apr_fault_ctx = '0;
    apr_end_fault = 1'b0;
    apr_end_fault_ctx = '0;
    fault_cause = '0;
    issue = 1'b0;
    retire = 1'b0;
    issue_ctx = '0;
    retire_ctx = '0;
    for (int c = 0; c < N; c++) begin
      cmd_enable[c] = chance(command_rate * 3);
      cmd_drain[c]  = chance(command_rate);
      cmd_reset[c]  = chance(command_rate / 2);
      stat_clr[c]   = chance(10);
      // Busy flags change in runs, and the banks are free most of the time
      if (busy_hold[c] > 0) begin
        busy_hold[c]--;
      end else begin
        busy_jobq[c] = chance(300);
        busy_sqrd[c] = chance(300);
        busy_sched[c] = chance(200);
        busy_ingress[c] = chance(300);
        busy_egress[c] = chance(300);
        busy_apri[c] = chance(300);
        for (int b = 0; b < 2; b++) begin
          bank_info[c][b].state = chance(700) ? BANK_FREE : bank_state_e'(rand_below(4));
        end
        busy_hold[c] = int'(rand_below(12));
      end
    end
    if (chance(30)) begin
      fault = 1'b1;
      fault_ctx = CTX_W'(rand_below(N));
      fault_cause = 4'(1 << rand_below(3));
      // Now and then a reset in the same cycle
      if (chance(200)) begin
        cmd_reset[fault_ctx] = 1'b1;
      end
    end
    if (chance(20)) begin
      len_fault = 1'b1;
      len_fault_ctx = CTX_W'(rand_below(N));
    end
    if (chance(20)) begin
      apr_fault = 1'b1;
      apr_fault_ctx = CTX_W'(rand_below(N));
    end
    // The fifth block end, now and then for the context of a length fault
    if (chance(20)) begin
      apr_end_fault = 1'b1;
      apr_end_fault_ctx = (apr_fault && chance(300)) ? apr_fault_ctx : CTX_W'(rand_below(N));
      if (apr_fault && apr_end_fault_ctx == apr_fault_ctx) begin
        cov_len_twice++;
      end
    end
    begin
      int c;
      c = int'(rand_below(N));
      if ((ctx_state[c] == CTX_RUNNING || ctx_state[c] == CTX_DRAINING) && chance(400)) begin
        issue = 1'b1;
        issue_ctx = CTX_W'(c);
      end
      c = int'(rand_below(N));
      if (in_flight[c] > 0 && chance(450)) begin
        retire = 1'b1;
        retire_ctx = CTX_W'(c);
      end
    end
    if (issue) begin
      in_flight[issue_ctx]++;
    end
    if (retire) begin
      in_flight[retire_ctx]--;
    end

    stat_vec = chance(300);
    stat_blk = chance(100);
    stat_qr = chance(100);
    stat_drop = chance(100);
    stat_proto = !stat_drop && chance(100);
    stat_apr_drop = chance(100);
    stat_ctx = CTX_W'(rand_below(N));
    stat_apr_ctx = CTX_W'(rand_below(N));
    stat_vec_ctx = CTX_W'(rand_below(N));
    stat_blk_ctx = CTX_W'(rand_below(N));
    stat_qr_ctx = CTX_W'(rand_below(N));
    e.valid = '{
        stat_vec,
        stat_blk,
        stat_drop,
        stat_proto,
        stat_qr,
        stat_apr_drop,
        apr_fault,
        apr_end_fault
    };
    e.ctx = '{
        int'(stat_vec_ctx),
        int'(stat_blk_ctx),
        int'(stat_ctx),
        int'(stat_ctx),
        int'(stat_qr_ctx),
        int'(stat_apr_ctx),
        int'(apr_fault_ctx),
        int'(apr_end_fault_ctx)
    };
    e.clr = stat_clr;
    stat_pipe.push_back(e);

    // Remember what the DUT sees in this cycle
    for (int c = 0; c < N; c++) begin
      prev[c].enable = cmd_enable[c];
      prev[c].drain = cmd_drain[c];
      prev[c].reset = cmd_reset[c];
      prev[c].fault_bits = '0;
      if (fault && int'(fault_ctx) == c) begin
        prev[c].fault_bits = prev[c].fault_bits | fault_cause;
      end
      if (len_fault && int'(len_fault_ctx) == c) begin
        prev[c].fault_bits[LEN_ERR] = 1'b1;
      end
      if (apr_fault && int'(apr_fault_ctx) == c) begin
        prev[c].fault_bits[APRI_ERR] = 1'b1;
      end
      if (apr_end_fault && int'(apr_end_fault_ctx) == c) begin
        prev[c].fault_bits[APRI_ERR] = 1'b1;
      end
      prev[c].work_idle = in_flight[c] == (issue && int'(issue_ctx) == c ? 1 : 0)
          - (retire && int'(retire_ctx) == c ? 1 : 0) && !busy_sqrd[c] && !busy_sched[c]
          && !busy_jobq[c];
      prev[c].banks_free = bank_info[c][0].state == BANK_FREE && bank_info[c][1].state == BANK_FREE;
      prev[c].units_idle = !busy_ingress[c] && !busy_egress[c] && !busy_apri[c];
      prev[c].apri_only = !busy_ingress[c] && !busy_egress[c] && busy_apri[c];
      prev[c].state = ctx_state[c];
      prev[c].epoch = ctx_epoch[c];
      prev[c].state_epoch = state_epoch[c];
      prev[c].cause = cause[c];
    end
  endtask

  // Directed resets of one context
  // Each run starts from a global reset with every unit idle. Bit t of
  // resets (enables) gives a RESET (ENABLE) in cycle t, and the job queue
  // reads busy in cycles below busy_until. Cycle counts are from cycle 0.
  localparam int DIRECTED_CTX = 1;
  localparam int DIRECTED_CYCLES = 120;

  typedef struct {
    int done_at;    // first cycle read as DISABLED after RESETTING, or -1
    int flush_at;   // first cycle with the flush pulse, or -1
    int flushes;
    int reset_events;
    bit enabled;    // the context was RUNNING at the end
    bit [EPOCH_W-1:0] epoch;
    bit [EPOCH_W-1:0] state_epoch;
  } reset_run_t;

  task automatic quiet_inputs();
    cmd_enable = '0;
    cmd_drain = '0;
    cmd_reset = '0;
    fault = 1'b0;
    len_fault = 1'b0;
    apr_fault = 1'b0;
    apr_end_fault = 1'b0;
    issue = 1'b0;
    retire = 1'b0;
    stat_vec = 1'b0;
    stat_blk = 1'b0;
    stat_qr = 1'b0;
    stat_drop = 1'b0;
    stat_proto = 1'b0;
    stat_apr_drop = 1'b0;
    stat_clr = '0;
    busy_jobq = '0;
    busy_sqrd = '0;
    busy_sched = '0;
    busy_ingress = '0;
    busy_egress = '0;
    busy_apri = '0;
    for (int c = 0; c < N; c++) begin
      bank_info[c][0] = '0;
      bank_info[c][1] = '0;
    end
  endtask

  task automatic reset_run(bit [127:0] resets, bit [127:0] enables, int busy_until,
                           output reset_run_t run);
    bit left;
    rst_n = 1'b0;
    quiet_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run.done_at = -1;
    run.flush_at = -1;
    run.flushes = 0;
    run.reset_events = 0;
    left = 1'b0;
    for (int t = 0; t < DIRECTED_CYCLES; t++) begin
      cmd_reset[DIRECTED_CTX] = resets[t];
      cmd_enable[DIRECTED_CTX] = enables[t];
      busy_jobq[DIRECTED_CTX] = t < busy_until;
      @(negedge clk);
      if (ctx_flush[DIRECTED_CTX]) begin
        run.flushes++;
        if (run.flush_at < 0) begin
          run.flush_at = t + 1;
        end
      end
      run.reset_events += int'(evt_reset_done[DIRECTED_CTX]);
      if (ctx_state[DIRECTED_CTX] == CTX_RESETTING) begin
        left = 1'b1;
      end else if (left && run.done_at < 0) begin
        run.done_at = t + 1;
      end
    end
    run.enabled = ctx_state[DIRECTED_CTX] == CTX_RUNNING;
    run.epoch = ctx_epoch[DIRECTED_CTX];
    run.state_epoch = state_epoch[DIRECTED_CTX];
    quiet_inputs();
  endtask

  task automatic expect_run(string name, reset_run_t run, int done_at, int resets);
    if (run.done_at != done_at || run.flushes != 1 || run.reset_events != 1
        || run.epoch != EPOCH_W'(1) || run.state_epoch != EPOCH_W'(resets) || run.enabled) begin
      error($sformatf(
            "%s: DISABLED from cycle %0d (expected %0d), %0d flushes, %0d RESET_DONE, work epoch %0d, CTX_STATE epoch %0d (expected %0d), RUNNING %0b",
            name, run.done_at, done_at, run.flushes, run.reset_events, run.epoch, run.state_epoch,
            EPOCH_W'(resets), run.enabled));
    end
  endtask

  task automatic directed_resets();
    reset_run_t run;
    int base;
    int last;
    int storm_end;

    // One RESET, for the cycle of completion without further commands
    reset_run(128'h1, '0, 0, run);
    base = run.done_at;
    expect_run("one RESET", run, base, 1);
    if (base < 3 || base > 40) begin
      error($sformatf("one RESET completes in cycle %0d", base));
      return;
    end
    last = base - 1;
    $display("directed resets: one RESET alone reads DISABLED from cycle %0d", base);

    // A second RESET in every RESETTING cycle. Only one in the last cycle
    // delays the completion, by one cycle.
    for (int k = 1; k <= last; k++) begin
      reset_run(128'h1 | (128'h1 << k), '0, 0, run);
      expect_run($sformatf("second RESET in cycle %0d of %0d", k, last), run,
                 k == last ? base + 1 : base, 2);
    end

    // ENABLE with the RESET in the last cycle, and in the cycle that RESET
    // adds, is ignored. ENABLE in the first DISABLED cycle applies.
    reset_run(128'h1 | (128'h1 << last), 128'h1 << last, 0, run);
    expect_run("RESET and ENABLE in the last cycle", run, base + 1, 2);
    reset_run(128'h1 | (128'h1 << last), 128'h1 << base, 0, run);
    expect_run("ENABLE in the cycle a late RESET adds", run, base + 1, 2);
    reset_run(128'h1 | (128'h1 << last), 128'h1 << (base + 1), 0, run);
    if (!run.enabled) begin
      error("ENABLE in the first DISABLED cycle after a late RESET was ignored");
    end

    // A RESET in each of 20 cycles. Each one in a last cycle holds the
    // context, so it completes one cycle after the storm.
    storm_end = 19;
    reset_run((128'h1 << (storm_end + 1)) - 1, '0, 0, run);
    expect_run("RESET in 20 cycles", run, storm_end >= last ? storm_end + 2 : base, 20);

    // The same storm with work in flight past it. The work epoch moves once,
    // while the CTX_STATE epoch wraps, and the flush waits for the work.
    reset_run((128'h1 << (storm_end + 1)) - 1, '0, 40, run);
    if (run.flush_at <= 40 || run.flushes != 1 || run.reset_events != 1 || run.epoch != EPOCH_W'(1)
        || run.state_epoch != EPOCH_W'(20) || run.done_at <= run.flush_at) begin
      error($sformatf(
            "RESET in 20 cycles with work until cycle 40: flush in cycle %0d (%0d), DISABLED from %0d, work epoch %0d, CTX_STATE epoch %0d",
            run.flush_at, run.flushes, run.done_at, run.epoch, run.state_epoch));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", rng_state)) begin
      rng_state = 64'd1;
    end
    rng_state = rng_state ^ 64'h9e3779b97f4a7c15;
    errors = 0;
    rst_n = 1'b0;
    cmd_enable = '0;
    cmd_drain = '0;
    cmd_reset = '0;
    stat_clr = '0;
    fault = 1'b0;
    len_fault = 1'b0;
    apr_fault = 1'b0;
    apr_end_fault = 1'b0;
    issue = 1'b0;
    retire = 1'b0;
    stat_vec = 1'b0;
    stat_blk = 1'b0;
    stat_qr = 1'b0;
    stat_drop = 1'b0;
    stat_proto = 1'b0;
    stat_apr_drop = 1'b0;
    for (int c = 0; c < N; c++) begin
      in_flight[c] = 0;
      flushed[c] = 1'b0;
      idle_for[c] = 0;
      busy_hold[c] = 0;
      busy_jobq[c] = 1'b0;
      busy_sqrd[c] = 1'b0;
      busy_sched[c] = 1'b0;
      busy_ingress[c] = 1'b0;
      busy_egress[c] = 1'b0;
      busy_apri[c] = 1'b0;
      for (int b = 0; b < 2; b++) begin
        bank_info[c][b] = '0;
      end
      for (int k = 0; k < NUM_STATS; k++) begin
        model_stat[c][k] = 0;
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < N; c++) begin
      if (ctx_state[c] != CTX_DISABLED || ctx_epoch[c] != '0 || state_epoch[c] != '0
          || cause[c] != '0) begin
        error("state after reset");
      end
    end
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle > 0) begin
        check();
      end
      drive(cycle < CYCLES / 2 ? 0 : 1);
    end
    $display("enables %0d, drains done %0d, resets done %0d (from DISABLED %0d, again while RESETTING %0d, in the last cycle %0d)",
             cov_enable, cov_drain_done, cov_reset_done, cov_reset_disabled, cov_reset_again, cov_reset_held);
    $display("faults %0d, causes added while faulted %0d, resets winning over a fault %0d",
             cov_fault, cov_accumulate, cov_reset_wins);
    $display("statistics clears meeting an increment %0d, causes cleared at completion %0d",
             cov_clear_wins, cov_cause_cleared);
    $display("a priori faults %0d, two length errors of one context in a cycle %0d",
             cov_apri_fault, cov_len_twice);
    $display("finishing cycles held by the a priori buffer alone %0d", cov_apri_held);
    directed_resets();
    if (cov_enable < 100 || cov_drain_done < 20 || cov_reset_done < 100 || cov_fault < 100
        || cov_accumulate < 20 || cov_reset_wins < 5 || cov_reset_disabled < 5
        || cov_clear_wins < 20 || cov_reset_again < 5 || cov_cause_cleared < 5
        || cov_apri_fault < 100 || cov_len_twice < 20 || cov_apri_held < 20) begin
      error("a case was not reached often enough");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
