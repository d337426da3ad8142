// Job control of the QR engine. A started job waits in a one-deep slot, the
// engine takes it from there when idle, and once the QR, the scalars and the
// channel load are all done we write the store entries back in index order.
// The context epoch is checked in every cycle of write-back, and a job that
// turns stale withdraws its held write and ends without o_done.
module jmd_sqrd_job
  import jmd_pkg::*;
#(
    localparam int WB_INDEX_W = $clog2(QR_WRITES)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // job queue
    input  logic                      i_job_start,
    input  qr_job_t                   i_job,
    output logic                      o_qr_ready,
    input  logic    [    EPOCH_W-1:0] i_ctx_epoch  [NUM_CTX],
    output logic    [    NUM_CTX-1:0] o_ctx_busy,
    // running job
    output logic                      o_start,
    output logic    [       NR_W-1:0] o_start_nr,
    output logic    [       NT_W-1:0] o_start_nt,
    output logic                      o_busy,
    output logic    [      CTX_W-1:0] o_ctx,
    output logic                      o_bank,
    output logic    [       NR_W-1:0] o_nr,
    output logic    [       NT_W-1:0] o_nt,
    output logic    [LLR_SCALE_W-1:0] o_llr_scale,
    output logic    [    CLAMP_W-1:0] o_clamp,
    output logic    [      AMP_W-1:0] o_amp,
    // engine progress
    input  logic                      i_sigma_valid,
    output logic                      o_sigma_done,
    input  logic                      i_qr_done,
    input  logic                      i_scalar_busy,
    input  logic                      i_load_done,
    // write-back
    output logic    [ WB_INDEX_W-1:0] o_wb_index,
    input  logic    [    STORE_W-1:0] i_wb_store,
    input  logic                      i_wb_half,
    input  logic    [  QH_HALF_W-1:0] i_wb_data,
    input  logic                      i_wb_last,
    output logic                      o_wr_valid,
    input  logic                      i_wr_ready,
    output logic    [    STORE_W-1:0] o_wr_store,
    output logic                      o_wr_half,
    output logic    [  QH_HALF_W-1:0] o_wr_data,
    output logic                      o_done,
    output logic    [QR_CYCLES_W-1:0] o_done_cycles
);

  localparam logic [QR_CYCLES_W-1:0] CYCLES_MAX = '1;
  // The count includes the cycle the job spent entering the slot
  localparam logic [QR_CYCLES_W-1:0] CYCLES_START = QR_CYCLES_W'(2);

  // Job slot. Every job enters the slot first, so nothing in the engine
  // hangs off i_job_start or i_job.
  logic    slot_valid_r;
  qr_run_t slot_job_r;
  logic    engine_busy_r;
  qr_run_t job_r;
  logic    engine_start;
  logic    engine_finish;
  logic    unused_job;

  // The bank is the sequence number's only use here, and the K-best size
  // matters only to the level stages
  assign unused_job   = ^{i_job.seq, i_job.mode.k};
  assign engine_start = !engine_busy_r && slot_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r  <= 1'b0;
      engine_busy_r <= 1'b0;
    end else begin
      if (i_job_start) begin
        slot_valid_r <= 1'b1;
      end else if (engine_start) begin
        slot_valid_r <= 1'b0;
      end
      if (engine_start) begin
        engine_busy_r <= 1'b1;
      end else if (engine_finish) begin
        engine_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_start) begin
      slot_job_r.ctx       <= i_job.ctx;
      slot_job_r.epoch     <= i_job.epoch;
      slot_job_r.bank      <= i_job.bank;
      slot_job_r.nr        <= i_job.mode.nr;
      slot_job_r.nt        <= i_job.mode.nt;
      slot_job_r.mod       <= i_job.mode.mod;
      slot_job_r.llr_scale <= i_job.mode.llr_scale;
      slot_job_r.clamp     <= i_job.mode.clamp;
    end
    if (engine_start) begin
      job_r <= slot_job_r;
    end
  end

  assign o_qr_ready = !slot_valid_r;

  always_comb begin
    o_ctx_busy = '0;
    if (slot_valid_r) begin
      o_ctx_busy[slot_job_r.ctx] = 1'b1;
    end
    if (engine_busy_r) begin
      o_ctx_busy[job_r.ctx] = 1'b1;
    end
  end

  assign o_start     = engine_start;
  assign o_start_nr  = slot_job_r.nr;
  assign o_start_nt  = slot_job_r.nt;
  assign o_busy      = engine_busy_r;
  assign o_ctx       = job_r.ctx;
  assign o_bank      = job_r.bank;
  assign o_nr        = job_r.nr;
  assign o_nt        = job_r.nt;
  assign o_llr_scale = job_r.llr_scale;
  assign o_clamp     = job_r.clamp;

  always_comb begin
    case (job_r.mod)
      MOD_QPSK:  o_amp = AMP_QPSK;
      MOD_QAM16: o_amp = AMP_QAM16;
      default:   o_amp = AMP_QAM64;
    endcase
  end

  // Engine phases
  typedef enum logic [1:0] {
    ENGINE_IDLE,
    ENGINE_RUN,
    ENGINE_WRITE
  } engine_e;

  engine_e engine_r;
  logic    stale;
  logic    sigma_done_r;

  assign stale = i_ctx_epoch[job_r.ctx] != job_r.epoch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sigma_done_r <= 1'b0;
    end else if (engine_start) begin
      sigma_done_r <= 1'b0;
    end else if (i_sigma_valid) begin
      sigma_done_r <= 1'b1;
    end
  end

  assign o_sigma_done = sigma_done_r;

  // Write-back
  logic [ WB_INDEX_W-1:0] wb_index_r;
  logic [ WB_INDEX_W-1:0] wb_index;
  logic                   wr_valid_r;
  logic [    STORE_W-1:0] wr_store_r;
  logic                   wr_half_r;
  logic [  QH_HALF_W-1:0] wr_data_r;
  logic                   wr_last_r;
  logic                   wr_load;
  logic                   done_r;
  logic [QR_CYCLES_W-1:0] cycles_r;
  logic                   wb_begin;

  assign wb_begin = engine_r == ENGINE_RUN && i_qr_done && !i_scalar_busy && i_load_done;
  assign wb_index = wb_begin ? '0 : wb_index_r + 1'b1;
  assign wr_load  = (wb_begin && !stale) ||
      (engine_r == ENGINE_WRITE && o_wr_valid && i_wr_ready && !wr_last_r);

  assign o_wb_index = wb_index;

  always_ff @(posedge i_clk) begin
    if (wr_load) begin
      wb_index_r <= wb_index;
      wr_store_r <= i_wb_store;
      wr_half_r  <= i_wb_half;
      wr_data_r  <= i_wb_data;
      wr_last_r  <= i_wb_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      engine_r   <= ENGINE_IDLE;
      wr_valid_r <= 1'b0;
      done_r     <= 1'b0;
      cycles_r   <= '0;
    end else begin
      done_r <= 1'b0;
      if (engine_start) begin
        cycles_r <= CYCLES_START;
      end else if (cycles_r != CYCLES_MAX) begin
        cycles_r <= cycles_r + 1'b1;
      end
      case (engine_r)
        ENGINE_IDLE: begin
          if (engine_start) begin
            engine_r <= ENGINE_RUN;
          end
        end
        ENGINE_RUN: begin
          if (wb_begin) begin
            engine_r   <= stale ? ENGINE_IDLE : ENGINE_WRITE;
            wr_valid_r <= !stale;
          end
        end
        default: begin
          if (stale) begin
            engine_r   <= ENGINE_IDLE;
            wr_valid_r <= 1'b0;
          end else if (o_wr_valid && i_wr_ready && wr_last_r) begin
            engine_r   <= ENGINE_IDLE;
            wr_valid_r <= 1'b0;
            done_r     <= 1'b1;
          end
        end
      endcase
    end
  end

  assign engine_finish = (engine_r == ENGINE_RUN && wb_begin && stale) ||
      (engine_r == ENGINE_WRITE && (stale || (o_wr_valid && i_wr_ready && wr_last_r)));

  // A held write is withdrawn as soon as the job turns stale, so no stale entry
  // lands after a context reset
  assign o_wr_valid = wr_valid_r && !stale;
  assign o_wr_store = wr_store_r;
  assign o_wr_half = wr_half_r;
  assign o_wr_data = wr_data_r;
  assign o_done = done_r && !stale;
  assign o_done_cycles = cycles_r;

`ifndef SYNTHESIS
  // Writes of the running job
  logic [WB_INDEX_W:0] writes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || engine_start) begin
      writes_r <= '0;
    end else if (o_wr_valid && i_wr_ready) begin
      writes_r <= writes_r + 1'b1;
    end
  end

  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid && !i_wr_ready |=> stale || (o_wr_valid && $stable(
      o_wr_store
  ) && $stable(
      o_wr_half
  ) && $stable(
      o_wr_data
  ) && $stable(
      o_ctx
  ) && $stable(
      o_bank
  )));

  a_start_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_start |-> o_qr_ready);

  a_done_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> writes_r == (WB_INDEX_W + 1)'(QR_WRITES));

  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid |-> writes_r == (WB_INDEX_W + 1)'(wb_index_r));
`endif

endmodule
