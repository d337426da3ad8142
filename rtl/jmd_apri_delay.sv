// Delay RAM that hands each vector's a priori record to jmd_soft.
//
// A free-running cycle count names a slot for every frame of four cycles, and
// a vector's record goes into the slot of its issue cycle. Issues are at least
// four cycles apart, so two vectors never share a slot. We keep a flag and the
// cycle within the frame for each slot, and read the slot again exactly DELAY
// cycles after the issue.
module jmd_apri_delay
  import jmd_pkg::*;
#(
    parameter  int DELAY  = APR_SOFT_DELAY,
    localparam int SLOT_W = $clog2(APR_SLOTS)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_issue,
    output logic [     SLOT_W-1:0]            o_issue_slot,
    input  logic                              i_rec_valid,
    input  logic [     SLOT_W-1:0]            i_rec_slot,
    input  logic [  APR_REC_W-1:0]            i_rec_llr,
    output logic                              o_soft_valid,
    output logic [LLR_PER_VEC-1:0][LLR_W-1:0] o_soft_llr
);

  localparam int PHASE_W = $clog2(FRAME);
  localparam int CYCLE_W = SLOT_W + PHASE_W;
  // The record is written at most eight cycles after the issue, and a slot is
  // used again a whole lap of the count later
  localparam int DELAY_MIN = 10;
  localparam int DELAY_MAX = APR_SLOTS * FRAME - 32;

  logic [  CYCLE_W-1:0] cycle_r;
  logic [  CYCLE_W-1:0] due;
  logic [APR_SLOTS-1:0] busy_r;
  logic [  PHASE_W-1:0] phase_r      [APR_SLOTS];
  logic                 read;
  logic                 soft_valid_r;
  logic [APR_REC_W-1:0] rdata;

  if (DELAY < DELAY_MIN || DELAY > DELAY_MAX) begin : g_bad_delay
    $error("jmd_apri_delay: DELAY out of range");
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1'b1;
    end
  end

  assign o_issue_slot = cycle_r[CYCLE_W-1:PHASE_W];

  // The slot is read one cycle ahead of its output
  assign due = cycle_r - CYCLE_W'(DELAY - 1);
  assign read = busy_r[due[CYCLE_W-1:PHASE_W]] &&
      phase_r[due[CYCLE_W-1:PHASE_W]] == due[PHASE_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      if (read) begin
        busy_r[due[CYCLE_W-1:PHASE_W]] <= 1'b0;
      end
      if (i_issue) begin
        busy_r[o_issue_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      phase_r[o_issue_slot] <= cycle_r[PHASE_W-1:0];
    end
  end

  jmd_ram_1r1w #(
      .DEPTH(APR_SLOTS),
      .WIDTH(APR_REC_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_rec_valid),
      .i_waddr(i_rec_slot),
      .i_wdata(i_rec_llr),
      .i_re   (read),
      .i_raddr(due[CYCLE_W-1:PHASE_W]),
      .o_rdata(rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_valid_r <= 1'b0;
    end else begin
      soft_valid_r <= read;
    end
  end

  assign o_soft_valid = soft_valid_r;
  assign o_soft_llr   = rdata;

`ifndef SYNTHESIS
  a_delay_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> ##DELAY o_soft_valid);
  // verilator lint_off TICKCOUNT
  a_no_early_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_soft_valid |-> $past(i_issue, DELAY));
  // verilator lint_on TICKCOUNT
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> !busy_r[o_issue_slot]);
  a_record_before_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_valid |-> busy_r[i_rec_slot] && !(read && due[CYCLE_W-1:PHASE_W] == i_rec_slot));
`endif

endmodule
