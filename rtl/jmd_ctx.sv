// Context states, epochs, faults and statistics.
//
// Each context runs its own state machine. A reset or a drain first waits
// until the context's work has left the units that hold it, then sends one
// flush pulse, waits for the ingress, egress and a priori buffer to finish
// their part of the flush and returns the context to DISABLED with an event.
// Per-context vector counts in flight come from the scheduler's issues and
// the soft output's retires. Statistics are seven 32-bit counters per context.
module jmd_ctx
  import jmd_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic       [NUM_CTX-1:0] i_cmd_enable,
    input  logic       [NUM_CTX-1:0] i_cmd_drain,
    input  logic       [NUM_CTX-1:0] i_cmd_reset,
    input  logic                     i_fault,
    input  logic       [  CTX_W-1:0] i_fault_ctx,
    input  logic       [        3:0] i_fault_cause,
    input  logic                     i_len_fault,
    input  logic       [  CTX_W-1:0] i_len_fault_ctx,
    input  logic                     i_apr_fault,
    input  logic       [  CTX_W-1:0] i_apr_fault_ctx,
    input  logic                     i_apr_end_fault,
    input  logic       [  CTX_W-1:0] i_apr_end_fault_ctx,
    input  logic       [NUM_CTX-1:0] i_busy_jobq,
    input  logic       [NUM_CTX-1:0] i_busy_sqrd,
    input  logic       [NUM_CTX-1:0] i_busy_sched,
    input  logic       [NUM_CTX-1:0] i_busy_ingress,
    input  logic       [NUM_CTX-1:0] i_busy_egress,
    input  logic       [NUM_CTX-1:0] i_busy_apri,
    input  bank_info_t               i_bank_info        [NUM_CTX][2],
    input  logic                     i_issue,
    input  logic       [  CTX_W-1:0] i_issue_ctx,
    input  logic                     i_retire,
    input  logic       [  CTX_W-1:0] i_retire_ctx,
    output ctx_state_e               o_ctx_state        [NUM_CTX],
    output logic       [EPOCH_W-1:0] o_ctx_epoch        [NUM_CTX],
    output logic       [EPOCH_W-1:0] o_state_epoch      [NUM_CTX],
    output logic       [NUM_CTX-1:0] o_ctx_enable,
    output logic       [NUM_CTX-1:0] o_ctx_flush,
    output logic       [        4:0] o_fault_cause      [NUM_CTX],
    output logic       [NUM_CTX-1:0] o_evt_fault,
    output logic       [NUM_CTX-1:0] o_evt_reset_done,
    output logic       [NUM_CTX-1:0] o_evt_drain_done,
    // statistics
    input  logic                     i_stat_drop,
    input  logic                     i_stat_proto,
    input  logic       [  CTX_W-1:0] i_stat_ctx,
    input  logic                     i_stat_vec,
    input  logic       [  CTX_W-1:0] i_stat_vec_ctx,
    input  logic                     i_stat_blk,
    input  logic       [  CTX_W-1:0] i_stat_blk_ctx,
    input  logic                     i_stat_qr,
    input  logic       [  CTX_W-1:0] i_stat_qr_ctx,
    input  logic                     i_stat_apr_drop,
    input  logic       [  CTX_W-1:0] i_stat_apr_ctx,
    input  logic       [NUM_CTX-1:0] i_stat_clr,
    output logic       [       31:0] o_stat             [NUM_CTX][7]
);

  localparam int CAUSE_W = 5;
  localparam int JOBQ_CAUSE_W = 4;
  localparam int CAUSE_LEN_ERR = 3;
  localparam int CAUSE_APRI_ERR = 4;
  localparam int IN_FLIGHT_W = 8;
  localparam int STAT_W = 32;
  localparam int NUM_STATS = 7;
  localparam int STAT_VEC = 0;
  localparam int STAT_BLK = 1;
  localparam int STAT_DROP = 2;
  localparam int STAT_PROTO = 3;
  localparam int STAT_QR = 4;
  localparam int STAT_APR_DROP = 5;
  localparam int STAT_APR_LEN = 6;

  // Units see a grant or a flush a cycle or two after it happens, so
  // completion checks start only after this many cycles.
  localparam int SETTLE = 4;
  localparam int SETTLE_W = $clog2(SETTLE + 1);

  // Steps of a reset or drain
  localparam int FIN_W = 2;
  localparam logic [FIN_W-1:0] FIN_IDLE = 2'd0;
  localparam logic [FIN_W-1:0] FIN_WORK = 2'd1;
  localparam logic [FIN_W-1:0] FIN_UNITS = 2'd2;

  ctx_state_e                   state_r          [  NUM_CTX];
  logic       [    EPOCH_W-1:0] epoch_r          [  NUM_CTX];
  logic       [    EPOCH_W-1:0] state_epoch_r    [  NUM_CTX];
  logic       [    CAUSE_W-1:0] cause_r          [  NUM_CTX];
  logic       [      FIN_W-1:0] finish_r         [  NUM_CTX];
  logic       [   SETTLE_W-1:0] settle_r         [  NUM_CTX];
  logic       [IN_FLIGHT_W-1:0] in_flight_r      [  NUM_CTX];
  logic       [    NUM_CTX-1:0] enable_r;
  logic       [    NUM_CTX-1:0] flush_r;
  logic       [    NUM_CTX-1:0] evt_fault_r;
  logic       [    NUM_CTX-1:0] evt_reset_done_r;
  logic       [    NUM_CTX-1:0] evt_drain_done_r;

  logic       [    NUM_CTX-1:0] work_done;
  logic       [    NUM_CTX-1:0] flush_busy;

  logic       [  NUM_STATS-1:0] stat_event;
  logic       [      CTX_W-1:0] stat_event_ctx   [NUM_STATS];
  logic       [  NUM_STATS-1:0] stat_event_r;
  logic       [      CTX_W-1:0] stat_event_ctx_r [NUM_STATS];
  logic       [     STAT_W-1:0] stat_inc         [NUM_STATS];
  logic                         end_fault_r;
  logic       [      CTX_W-1:0] end_fault_ctx_r;
  logic       [     STAT_W-1:0] end_fault_inc;
  logic       [     STAT_W-1:0] stat_r           [  NUM_CTX] [NUM_STATS];

  // Vectors in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        in_flight_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic up;
        logic down;
        up   = i_issue && i_issue_ctx == CTX_W'(c);
        down = i_retire && i_retire_ctx == CTX_W'(c);
        if (up && !down) begin
          in_flight_r[c] <= in_flight_r[c] + 1'b1;
        end else if (down && !up) begin
          in_flight_r[c] <= in_flight_r[c] - 1'b1;
        end
      end
    end
  end

  // Completion conditions
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      logic idle;
      idle = (in_flight_r[c] == '0) && !i_busy_sqrd[c] && !i_busy_sched[c];
      if (state_r[c] == CTX_RESETTING) begin
        work_done[c] = idle && !i_busy_jobq[c];
      end else begin
        // A drain ends only once the last LLR beat has left
        work_done[c] = idle && !i_busy_jobq[c] && !i_busy_egress[c]
            && (i_bank_info[c][0].state == BANK_FREE) && (i_bank_info[c][1].state == BANK_FREE);
      end
    end
  end

  assign flush_busy = i_busy_ingress | i_busy_egress | i_busy_apri;

  // State machines
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        state_r[c] <= CTX_DISABLED;
        epoch_r[c] <= '0;
        state_epoch_r[c] <= '0;
        cause_r[c] <= '0;
        finish_r[c] <= FIN_IDLE;
        settle_r[c] <= '0;
      end
      enable_r         <= '0;
      flush_r          <= '0;
      evt_fault_r      <= '0;
      evt_reset_done_r <= '0;
      evt_drain_done_r <= '0;
    end else begin
      enable_r         <= '0;
      flush_r          <= '0;
      evt_fault_r      <= '0;
      evt_reset_done_r <= '0;
      evt_drain_done_r <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        logic [CAUSE_W-1:0] cause_in;
        logic runs;
        logic reset_go;
        logic fault_go;
        logic drain_go;
        logic enable_go;

        cause_in = '0;
        if (i_fault && i_fault_ctx == CTX_W'(c)) begin
          cause_in[JOBQ_CAUSE_W-1:0] = i_fault_cause;
        end
        if (i_len_fault && i_len_fault_ctx == CTX_W'(c)) begin
          cause_in[CAUSE_LEN_ERR] = 1'b1;
        end
        if ((i_apr_fault && i_apr_fault_ctx == CTX_W'(c)) ||
            (i_apr_end_fault && i_apr_end_fault_ctx == CTX_W'(c))) begin
          cause_in[CAUSE_APRI_ERR] = 1'b1;
        end

        runs      = (state_r[c] == CTX_RUNNING) || (state_r[c] == CTX_DRAINING);
        reset_go  = i_cmd_reset[c] && (state_r[c] != CTX_RESETTING);
        fault_go  = (cause_in != '0) && runs;
        drain_go  = i_cmd_drain[c] && (state_r[c] == CTX_RUNNING);
        enable_go = i_cmd_enable[c] && (state_r[c] == CTX_DISABLED);

        // CTX_STATE shows an epoch that every RESET moves. The epoch that
        // tags work moves only on the RESET that starts a reset, so that
        // RESETs repeated while RESETTING cannot wrap it back to the tag of
        // the work still in flight.
        if (i_cmd_reset[c]) begin
          state_epoch_r[c] <= state_epoch_r[c] + 1'b1;
        end

        // A reset in the cycle of a fault wins and the fault is dropped
        if (!reset_go && (runs || state_r[c] == CTX_FAULTED)) begin
          cause_r[c] <= cause_r[c] | cause_in;
        end

        if (reset_go) begin
          state_r[c]  <= CTX_RESETTING;
          epoch_r[c]  <= epoch_r[c] + 1'b1;
          finish_r[c] <= FIN_WORK;
          settle_r[c] <= SETTLE_W'(SETTLE);
        end else if (fault_go) begin
          state_r[c]     <= CTX_FAULTED;
          finish_r[c]    <= FIN_IDLE;
          evt_fault_r[c] <= 1'b1;
        end else if (drain_go) begin
          state_r[c]  <= CTX_DRAINING;
          finish_r[c] <= FIN_WORK;
          settle_r[c] <= SETTLE_W'(SETTLE);
        end else if (enable_go) begin
          state_r[c]  <= CTX_RUNNING;
          enable_r[c] <= 1'b1;
        end else if (settle_r[c] != '0) begin
          settle_r[c] <= settle_r[c] - 1'b1;
        end else begin
          case (finish_r[c])
            FIN_WORK: begin
              if (work_done[c]) begin
                flush_r[c]  <= 1'b1;
                finish_r[c] <= FIN_UNITS;
                settle_r[c] <= SETTLE_W'(SETTLE);
              end
            end
            // A RESET in what would be the last RESETTING cycle keeps the
            // context RESETTING for one more cycle
            FIN_UNITS: begin
              if (!flush_busy[c] && !i_cmd_reset[c]) begin
                state_r[c]          <= CTX_DISABLED;
                cause_r[c]          <= '0;
                finish_r[c]         <= FIN_IDLE;
                evt_reset_done_r[c] <= state_r[c] == CTX_RESETTING;
                evt_drain_done_r[c] <= state_r[c] == CTX_DRAINING;
              end
            end
            default: ;
          endcase
        end
      end
    end
  end

  assign o_ctx_state = state_r;
  assign o_ctx_epoch = epoch_r;
  assign o_state_epoch = state_epoch_r;
  assign o_fault_cause = cause_r;
  assign o_ctx_enable = enable_r;
  assign o_ctx_flush = flush_r;
  assign o_evt_fault = evt_fault_r;
  assign o_evt_reset_done = evt_reset_done_r;
  assign o_evt_drain_done = evt_drain_done_r;

  // Statistics
  // Events are registered before they count, while a clear acts in the cycle
  // its write is performed. A clear in the cycle of an increment wins.
  assign stat_event[STAT_VEC] = i_stat_vec;
  assign stat_event[STAT_BLK] = i_stat_blk;
  assign stat_event[STAT_DROP] = i_stat_drop;
  assign stat_event[STAT_PROTO] = i_stat_proto;
  assign stat_event[STAT_QR] = i_stat_qr;
  assign stat_event[STAT_APR_DROP] = i_stat_apr_drop;
  assign stat_event[STAT_APR_LEN] = i_apr_fault;
  assign stat_event_ctx[STAT_VEC] = i_stat_vec_ctx;
  assign stat_event_ctx[STAT_BLK] = i_stat_blk_ctx;
  assign stat_event_ctx[STAT_DROP] = i_stat_ctx;
  assign stat_event_ctx[STAT_PROTO] = i_stat_ctx;
  assign stat_event_ctx[STAT_QR] = i_stat_qr_ctx;
  assign stat_event_ctx[STAT_APR_DROP] = i_stat_apr_ctx;
  assign stat_event_ctx[STAT_APR_LEN] = i_apr_fault_ctx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_event_r    <= '0;
      end_fault_r     <= 1'b0;
      end_fault_ctx_r <= '0;
      for (int k = 0; k < NUM_STATS; k++) begin
        stat_event_ctx_r[k] <= '0;
      end
    end else begin
      stat_event_r     <= stat_event;
      stat_event_ctx_r <= stat_event_ctx;
      end_fault_r      <= i_apr_end_fault;
      end_fault_ctx_r  <= i_apr_end_fault_ctx;
    end
  end

  // STAT_APR_LEN has a second source, the fifth block end from jmd_apri. When
  // both name one context they count two in one step.
  always_comb begin
    for (int k = 0; k < NUM_STATS; k++) begin
      stat_inc[k] = stat_r[stat_event_ctx_r[k]][k] + 1'b1;
    end
    if (stat_event_r[STAT_APR_LEN] && end_fault_r
        && end_fault_ctx_r == stat_event_ctx_r[STAT_APR_LEN]) begin
      stat_inc[STAT_APR_LEN] = stat_r[stat_event_ctx_r[STAT_APR_LEN]][STAT_APR_LEN] + STAT_W'(2);
    end
    end_fault_inc = stat_r[end_fault_ctx_r][STAT_APR_LEN] + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        for (int k = 0; k < NUM_STATS; k++) begin
          stat_r[c][k] <= '0;
        end
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        for (int k = 0; k < NUM_STATS; k++) begin
          if (i_stat_clr[c]) begin
            stat_r[c][k] <= '0;
          end else if (stat_event_r[k] && stat_event_ctx_r[k] == CTX_W'(c)) begin
            stat_r[c][k] <= stat_inc[k];
          end else if (k == STAT_APR_LEN && end_fault_r && end_fault_ctx_r == CTX_W'(c)) begin
            stat_r[c][k] <= end_fault_inc;
          end
        end
      end
    end
  end

  assign o_stat = stat_r;

`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_check
    ctx_state_e state;
    ctx_state_e state_before_r;
    assign state = state_r[c];

    always_ff @(posedge i_clk) begin
      state_before_r <= state;
    end

    a_no_retire_when_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_retire && i_retire_ctx == CTX_W'(c) && !(i_issue && i_issue_ctx == CTX_W'(c))
        |-> in_flight_r[c] != '0);

    a_in_flight_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r[c] != '1);

    a_flush_pulse :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctx_flush[c] |=> !o_ctx_flush[c]);

    a_flush_when_finishing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ctx_flush[c] |-> state_r[c] == CTX_RESETTING || state_r[c] == CTX_DRAINING);

    a_enable_from_disabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ctx_enable[c] |-> state == CTX_RUNNING && state_before_r == CTX_DISABLED);

    a_state_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[c] inside {CTX_DISABLED, CTX_RUNNING, CTX_DRAINING, CTX_RESETTING, CTX_FAULTED});

    a_no_issue_when_stopped :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_issue && i_issue_ctx == CTX_W'(c) |->
        state_r[c] == CTX_RUNNING || state_r[c] == CTX_DRAINING);
  end

  a_drop_proto_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_stat_drop && i_stat_proto));
`endif

endmodule
