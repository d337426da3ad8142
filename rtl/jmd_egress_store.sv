// Egress word and metadata stores, with the pick that reads them.
//
// Packed words are written at their context's write pointer on even cycles.
// On odd cycles a round-robin pick reads the head word of a context that has
// a word and a credit, and asks for as many of its beats as the credits
// allow. A full word on a single credit is split, and its high beat goes with
// a later pick of the same context.
module jmd_egress_store
  import jmd_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // words from the packer
    input  logic                    i_wr_valid,
    input  logic [       CTX_W-1:0] i_wr_ctx,
    input  logic [  EGR_WORD_W-1:0] i_wr_data,
    input  logic [  EGR_META_W-1:0] i_wr_meta,
    output logic                    o_write,
    // chain pointers
    input  logic [  EGR_PAGE_W-1:0] i_wr_page   [NUM_CTX],
    input  logic [  EGR_SLOT_W-1:0] i_wr_slot   [NUM_CTX],
    input  logic [  EGR_PAGE_W-1:0] i_rd_page   [NUM_CTX],
    input  logic [  EGR_SLOT_W-1:0] i_rd_slot   [NUM_CTX],
    // pick conditions
    input  logic [     NUM_CTX-1:0] i_ready,
    input  logic                    i_room,
    input  logic [     NUM_CTX-1:0] i_credit_one,
    input  logic [     NUM_CTX-1:0] i_credit_two,
    input  logic [     NUM_CTX-1:0] i_flush_wait,
    input  logic [     NUM_CTX-1:0] i_ctx_flush,
    input  logic                    i_finish,
    input  logic [       CTX_W-1:0] i_finish_ctx,
    // pick, with the word one cycle later
    output logic                    o_pick,
    output logic [       CTX_W-1:0] o_pick_ctx,
    output logic [     NUM_CTX-1:0] o_pick_done,
    output logic [  EGR_META_W-1:0] o_pick_meta,
    output logic                    o_pick_low,
    output logic                    o_pick_high,
    output logic [  EGR_PAGE_W-1:0] o_pick_page,
    output logic [EGR_OFFSET_W-1:0] o_pick_slot,
    output logic [  EGR_WORD_W-1:0] o_rdata
);

  logic                    odd_r;

  // Write
  logic                    write;
  logic [  EGR_ADDR_W-1:0] write_addr;

  // Pick
  logic [     NUM_CTX-1:0] pick_req;
  logic [     NUM_CTX-1:0] pick_grant;
  logic                    pick;
  logic [       CTX_W-1:0] pick_ctx;
  logic [  EGR_PAGE_W-1:0] pick_page;
  logic [EGR_OFFSET_W-1:0] pick_slot;
  logic [     NUM_CTX-1:0] second_r;
  logic [     NUM_CTX-1:0] split_req;
  logic [     NUM_CTX-1:0] pick_done;
  logic                    pick_low;
  logic                    pick_high;

  // Head metadata
  logic [  EGR_META_W-1:0] head_meta_r     [NUM_CTX];
  logic [  EGR_META_W-1:0] head_meta       [NUM_CTX];
  logic                    picked_r;
  logic [       CTX_W-1:0] picked_ctx_r;
  logic                    meta_re;
  logic                    meta_read_r;
  logic [       CTX_W-1:0] meta_read_ctx_r;
  logic [  EGR_META_W-1:0] meta_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      odd_r <= 1'b0;
    end else begin
      odd_r <= !odd_r;
    end
  end

  // Word write from the packer
  assign write = !odd_r && i_wr_valid;
  assign write_addr = {i_wr_page[i_wr_ctx], i_wr_slot[i_wr_ctx][EGR_OFFSET_W-1:0]};

  // Pick on odd cycles
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      head_meta[ctx] = (meta_read_r && meta_read_ctx_r == CTX_W'(ctx)) ?
          meta_rdata : head_meta_r[ctx];
      pick_req[ctx] = odd_r && i_room && i_ready[ctx] && i_credit_one[ctx] &&
          !i_flush_wait[ctx] && !i_ctx_flush[ctx];
      split_req[ctx] = !second_r[ctx] && !head_meta[ctx][EGR_META_HALF] && !i_credit_two[ctx];
    end
  end

  jmd_rr_arb #(
      .N(NUM_CTX)
  ) u_pick_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (pick_req),
      .i_advance    (pick),
      .o_grant      (pick_grant),
      .o_grant_idx  (pick_ctx),
      .o_grant_valid(pick)
  );

  assign pick_page = i_rd_page[pick_ctx];
  assign pick_slot = i_rd_slot[pick_ctx][EGR_OFFSET_W-1:0];

  // Beats of the pick. A full word on a single credit sends its low beat and
  // keeps its place, and the pick that finds it half-sent sends the high beat.
  assign pick_done = pick_grant & ~split_req;
  assign pick_low  = !second_r[pick_ctx];
  assign pick_high = !head_meta[pick_ctx][EGR_META_HALF] && !split_req[pick_ctx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_r <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (i_finish && i_finish_ctx == CTX_W'(ctx)) begin
          second_r[ctx] <= 1'b0;
        end else if (pick_grant[ctx]) begin
          second_r[ctx] <= split_req[ctx];
        end
      end
    end
  end

  jmd_ram_sp #(
      .DEPTH(EGR_WORDS),
      .WIDTH(EGR_WORD_W)
  ) u_word_ram (
      .i_clk  (i_clk),
      .i_en   (write || pick),
      .i_we   (write),
      .i_addr (write ? write_addr : {pick_page, pick_slot}),
      .i_wdata(i_wr_data),
      .o_rdata(o_rdata)
  );

  // A head word's metadata comes with its write when the context had no
  // word waiting, or is read back in the cycle after a pick.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      picked_r    <= 1'b0;
      meta_read_r <= 1'b0;
    end else begin
      picked_r    <= pick;
      meta_read_r <= meta_re;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      picked_ctx_r <= pick_ctx;
    end
    if (meta_re) begin
      meta_read_ctx_r <= picked_ctx_r;
    end
  end

  assign meta_re = picked_r && i_ready[picked_ctx_r] && !i_ctx_flush[picked_ctx_r];

  jmd_ram_1r1w #(
      .DEPTH(EGR_WORDS),
      .WIDTH(EGR_META_W)
  ) u_meta_ram (
      .i_clk  (i_clk),
      .i_we   (write),
      .i_waddr(write_addr),
      .i_wdata(i_wr_meta),
      .i_re   (meta_re),
      .i_raddr({i_rd_page[picked_ctx_r], i_rd_slot[picked_ctx_r][EGR_OFFSET_W-1:0]}),
      .o_rdata(meta_rdata)
  );

  always_ff @(posedge i_clk) begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (write && i_wr_ctx == CTX_W'(ctx) && !i_ready[ctx]) begin
        head_meta_r[ctx] <= i_wr_meta;
      end else if (meta_read_r && meta_read_ctx_r == CTX_W'(ctx)) begin
        head_meta_r[ctx] <= meta_rdata;
      end
    end
  end

  assign o_write = write;
  assign o_pick = pick;
  assign o_pick_ctx = pick_ctx;
  assign o_pick_done = pick_done;
  assign o_pick_meta = head_meta[pick_ctx];
  assign o_pick_low = pick_low;
  assign o_pick_high = pick_high;
  assign o_pick_page = pick_page;
  assign o_pick_slot = pick_slot;

`ifndef SYNTHESIS
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_check
    a_second_holds_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        second_r[ctx] |-> i_ready[ctx] && !head_meta[ctx][EGR_META_HALF]);
    a_second_on_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (pick_grant[ctx] && second_r[ctx]) |-> i_credit_one[ctx]);
    a_split_on_one_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (pick_grant[ctx] && split_req[ctx]) |-> i_credit_one[ctx] && !i_credit_two[ctx]);
  end

  a_pick_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick |-> i_rd_slot[pick_ctx] != EGR_PAGE_END);
  a_ram_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write && pick));
  a_write_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> !odd_r);
  a_read_odd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> odd_r);
`endif

endmodule
