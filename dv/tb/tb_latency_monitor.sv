// Group issue to last LLR beat latency per context, bound into jmd_top by the harness builds
module tb_latency_monitor
  import jmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Issue
    input logic     i_issue_valid,
    input vec_tag_t i_issue_tag,

    // LLR stream and abort
    input logic                    i_llr_tvalid,
    input logic                    i_llr_tready,
    input logic [LLR_PER_BEAT-1:0] i_llr_tkeep,
    input logic                    i_llr_tlast,
    input logic [       CTX_W-1:0] i_llr_tid,
    input logic                    i_lab_valid,
    input logic [       CTX_W-1:0] i_lab_ctx
);

  import "DPI-C" function void jmd_latency_group(
    input int ctx,
    input int k,
    input int cycles
  );
  import "DPI-C" function void jmd_latency_clear(
    input int ctx,
    input int groups,
    input int global_reset
  );
  import "DPI-C" function void jmd_latency_issue(
    input int ctx,
    input int group_first
  );

  typedef struct packed {
    longint issue_cycle;
    logic bank;
    logic [SEQ_W-1:0] seq;
    logic [EPOCH_W-1:0] epoch;
    logic [NT_W-1:0] nt;
    mod_e mod;
    kmode_e k;
    int first_llr;
    int vectors;
    logic closed;
    logic blk_last;
  } group_t;

  group_t groups[NUM_CTX][$];

  // LLRs issued in the block being issued, beats accepted in the block leaving
  int issue_llrs[NUM_CTX];
  int beat_index[NUM_CTX];
  longint cycle;

  function automatic int llrs_per_vector(logic [NT_W-1:0] nt, mod_e mod);
    return 2 * int'(nt) * (int'(mod) + 1);
  endfunction

  // LLR offset in the block just past the group's vectors so far
  function automatic int group_end(logic [CTX_W-1:0] ctx, int index);
    return groups[ctx][index].first_llr +
        groups[ctx][index].vectors * llrs_per_vector(groups[ctx][index].nt, groups[ctx][index].mod);
  endfunction

  // Beat accepted. A context's beats leave in issue order and are packed per
  // block, so the beat that holds a group's last LLR follows from the LLR
  // offsets of the groups ahead of it in the block.
  task automatic take_beat(logic [CTX_W-1:0] ctx);
    logic                    blk_last;
    int                      covered;
    logic                    block_end;
    logic                    last_beat;
    logic [LLR_PER_BEAT-1:0] keep;
    int                      first;

    if (groups[ctx].size() == 0) begin
      $error("latency monitor: ctx=%0d: LLR beat with no open group", ctx);
      return;
    end

    // LLRs issued so far in the block of the head group
    covered   = 0;
    block_end = 1'b0;
    for (int i = 0; i < groups[ctx].size(); i++) begin
      covered = group_end(ctx, i);
      if (!groups[ctx][i].closed) break;
      if (groups[ctx][i].blk_last) begin
        block_end = 1'b1;
        break;
      end
    end

    first = beat_index[ctx] * LLR_PER_BEAT;
    last_beat = block_end && covered <= first + LLR_PER_BEAT;
    if (covered <= first || (!last_beat && covered < first + LLR_PER_BEAT)) begin
      $error("latency monitor: ctx=%0d: LLR beat %0d of the block is ahead of the %0d LLRs issued",
             ctx, beat_index[ctx], covered);
      return;
    end

    keep = last_beat ? LLR_PER_BEAT'((1 << (covered - first)) - 1) : '1;
    if (i_llr_tlast != last_beat || i_llr_tkeep != keep) begin
      $error(
          "latency monitor: ctx=%0d: LLR beat %0d of the block has TLAST %0d TKEEP %h, expected %0d %h",
          ctx, beat_index[ctx], i_llr_tlast, i_llr_tkeep, last_beat, keep);
    end

    // Groups whose last LLR is in this beat
    while (groups[ctx].size() != 0) begin
      if (!groups[ctx][0].closed || group_end(ctx, 0) > first + LLR_PER_BEAT) break;
      jmd_latency_group(int'(ctx), 4 << int'(groups[ctx][0].k),
                        int'(cycle - groups[ctx][0].issue_cycle));
      blk_last = groups[ctx][0].blk_last;
      void'(groups[ctx].pop_front());
      if (blk_last) break;
    end
    beat_index[ctx] = last_beat ? 0 : beat_index[ctx] + 1;
  endtask

  // Vector issued
  task automatic take_issue(vec_tag_t tag);
    logic [CTX_W-1:0] ctx;
    group_t group;

    ctx = tag.ctx;
    jmd_latency_issue(int'(ctx), int'(tag.grp_first));
    if (tag.grp_first) begin
      if (groups[ctx].size() != 0 && !groups[ctx][$].closed) begin
        $error("latency monitor: ctx=%0d: group issued before the previous group's last vector",
               ctx);
        return;
      end
      group.issue_cycle = cycle;
      group.bank = tag.bank;
      group.seq = tag.seq;
      group.epoch = tag.epoch;
      group.nt = tag.nt;
      group.mod = tag.mod;
      group.k = tag.k;
      group.first_llr = issue_llrs[ctx];
      group.vectors = 0;
      group.closed = 1'b0;
      group.blk_last = 1'b0;
      groups[ctx].push_back(group);
    end else if (groups[ctx].size() == 0 || groups[ctx][$].closed) begin
      $error("latency monitor: ctx=%0d: vector issued outside a group", ctx);
      return;
    end

    group = groups[ctx][$];
    if (tag.bank != group.bank || tag.seq != group.seq || tag.epoch != group.epoch
        || tag.nt != group.nt || tag.mod != group.mod || tag.k != group.k) begin
      $error("latency monitor: ctx=%0d: vector of another block, epoch or mode inside a group",
             ctx);
      return;
    end
    group.vectors += 1;
    group.closed = tag.grp_last;
    group.blk_last = tag.grp_last && tag.blk_last;
    groups[ctx][groups[ctx].size()-1] = group;
    issue_llrs[ctx] = group.blk_last ? 0 : issue_llrs[ctx] + llrs_per_vector(tag.nt, tag.mod);
  endtask

  // A context reset or drain ends with the abort, and the global reset clears everything
  task automatic clear(logic [CTX_W-1:0] ctx, logic global_reset);
    if (!global_reset || groups[ctx].size() != 0)
      jmd_latency_clear(int'(ctx), groups[ctx].size(), int'(global_reset));
    groups[ctx].delete();
    issue_llrs[ctx] = 0;
    beat_index[ctx] = 0;
  endtask

  /* verilator lint_off BLKSEQ */
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) clear(CTX_W'(c), 1'b1);
      cycle = 0;
    end else begin
      if (i_llr_tvalid && i_llr_tready) take_beat(i_llr_tid);
      if (i_lab_valid) clear(i_lab_ctx, 1'b0);
      if (i_issue_valid) take_issue(i_issue_tag);
      cycle = cycle + 1;
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind jmd_top tb_latency_monitor u_latency_monitor (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_issue_valid(issue_valid),
    .i_issue_tag  (issue_tag),
    .i_llr_tvalid (o_llr_tvalid),
    .i_llr_tready (i_llr_tready),
    .i_llr_tkeep  (o_llr_tkeep),
    .i_llr_tlast  (o_llr_tlast),
    .i_llr_tid    (o_llr_tid),
    .i_lab_valid  (o_lab_valid),
    .i_lab_ctx    (o_lab_ctx)
);
