// Random-stimulus testbench for the concurrent forms of the formal properties.
// With STRAY set, the pools are also handed frees of pages nobody holds.
module tb_formal_sva #(
    parameter bit STRAY = 1'b0
);
  import jmd_pkg::*;

  localparam int CYCLES = 40000;

  logic clk;
  int   fifo_marked;
  int   fifo_full;
  int   ram_marked;
  int   ram_full;
  int   arb_longest;
  int   steady_longest;
  int   odd_longest;
  int   pool_flushed;
  int   pool_empty;
  int   pool_stray;
  int   pool_reissued;
  int   ports_flushed;
  int   ports_empty;
  int   ports_stray;
  int   ports_reissued;
  int   bank_ready;
  int   bank_freed;
  int   bank_reloaded;
  int   merge_checked   [6];
  int   axi_at_limit;
  int   axi_quiesced;
  int   axi_interleaved;
  int   ingress_freed;
  int   ingress_moved;
  int   ingress_flushed;
  int   ingress_drained;
  int   egress_freed;
  int   egress_flushed;
  int   egress_split;
  int   claim_popped;
  int   claim_spec;
  int   claim_waited;
  int   claim_faulted;
  int   apri_freed;
  int   apri_moved;
  int   apri_caught_up;
  int   apri_flushed;
  int   apri_crowded;
  int   apri_empty;

  initial clk = 1'b0;
  always #5 clk = !clk;

  tb_formal_fifo #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_fifo (
      .i_clk   (clk),
      .o_marked(fifo_marked),
      .o_full  (fifo_full)
  );

  tb_formal_fifo #(
      .WIDTH(1025),
      .DEPTH(4)
  ) u_fifo_ram (
      .i_clk   (clk),
      .o_marked(ram_marked),
      .o_full  (ram_full)
  );

  tb_formal_arb #(
      .N     (4),
      .STEADY(1'b0)
  ) u_arb (
      .i_clk    (clk),
      .o_longest(arb_longest)
  );

  tb_formal_arb #(
      .N     (4),
      .STEADY(1'b1)
  ) u_arb_steady (
      .i_clk    (clk),
      .o_longest(steady_longest)
  );

  tb_formal_arb #(
      .N     (3),
      .STEADY(1'b1)
  ) u_arb_odd (
      .i_clk    (clk),
      .o_longest(odd_longest)
  );

  tb_formal_pool #(
      .PAGES     (8),
      .OWNERS    (4),
      .FREE_PORTS(1),
      .STRAY     (STRAY)
  ) u_pool (
      .i_clk     (clk),
      .o_flushed (pool_flushed),
      .o_empty   (pool_empty),
      .o_stray   (pool_stray),
      .o_reissued(pool_reissued)
  );

  tb_formal_pool #(
      .PAGES     (4),
      .OWNERS    (2),
      .FREE_PORTS(2),
      .STRAY     (STRAY)
  ) u_pool_ports (
      .i_clk     (clk),
      .o_flushed (ports_flushed),
      .o_empty   (ports_empty),
      .o_stray   (ports_stray),
      .o_reissued(ports_reissued)
  );

  tb_formal_bank #(
      .STORES(3)
  ) u_bank (
      .i_clk     (clk),
      .o_ready   (bank_ready),
      .o_freed   (bank_freed),
      .o_reloaded(bank_reloaded)
  );

  tb_formal_merge #(
      .N         (2),
      .KEEP      (4),
      .LAYER_BASE(0),
      .REG_LAST  (1'b0)
  ) u_merge_2_4 (
      .i_clk    (clk),
      .o_checked(merge_checked[0])
  );

  tb_formal_merge #(
      .N         (4),
      .KEEP      (8),
      .LAYER_BASE(2),
      .REG_LAST  (1'b1)
  ) u_merge_4_8 (
      .i_clk    (clk),
      .o_checked(merge_checked[1])
  );

  tb_formal_merge #(
      .N         (4),
      .KEEP      (4),
      .LAYER_BASE(0),
      .REG_LAST  (1'b1)
  ) u_merge_4_4 (
      .i_clk    (clk),
      .o_checked(merge_checked[2])
  );

  tb_formal_merge #(
      .N         (8),
      .KEEP      (8),
      .LAYER_BASE(0),
      .REG_LAST  (1'b1)
  ) u_merge_8_8 (
      .i_clk    (clk),
      .o_checked(merge_checked[3])
  );

  tb_formal_merge #(
      .N         (8),
      .KEEP      (16),
      .LAYER_BASE(0),
      .REG_LAST  (1'b1)
  ) u_merge_8_16 (
      .i_clk    (clk),
      .o_checked(merge_checked[4])
  );

  tb_formal_merge #(
      .N         (16),
      .KEEP      (16),
      .LAYER_BASE(0),
      .REG_LAST  (1'b1)
  ) u_merge_16_16 (
      .i_clk    (clk),
      .o_checked(merge_checked[5])
  );

  tb_formal_axi #(
      .TAG_W(2)
  ) u_axi (
      .i_clk        (clk),
      .o_at_limit   (axi_at_limit),
      .o_quiesced   (axi_quiesced),
      .o_interleaved(axi_interleaved)
  );

  tb_formal_ingress u_ingress (
      .i_clk    (clk),
      .o_freed  (ingress_freed),
      .o_moved  (ingress_moved),
      .o_flushed(ingress_flushed),
      .o_drained(ingress_drained)
  );

  tb_formal_egress u_egress (
      .i_clk    (clk),
      .o_freed  (egress_freed),
      .o_flushed(egress_flushed),
      .o_split  (egress_split)
  );

  tb_formal_claim u_claim (
      .i_clk    (clk),
      .o_popped (claim_popped),
      .o_spec   (claim_spec),
      .o_waited (claim_waited),
      .o_faulted(claim_faulted)
  );

  tb_formal_apri u_apri (
      .i_clk      (clk),
      .o_freed    (apri_freed),
      .o_moved    (apri_moved),
      .o_caught_up(apri_caught_up),
      .o_flushed  (apri_flushed),
      .o_crowded  (apri_crowded),
      .o_empty    (apri_empty)
  );

  // Every check must have had work to do
  function automatic bit exercised(string name, int hits);
    $display("%-28s %0d", name, hits);
    return hits > 0;
  endfunction

  initial begin
    bit ok;

    repeat (CYCLES) @(posedge clk);
    ok = 1'b1;
    ok &= exercised("fifo marked words", fifo_marked);
    ok &= exercised("fifo full cycles", fifo_full);
    ok &= exercised("ram fifo marked words", ram_marked);
    ok &= exercised("ram fifo full cycles", ram_full);
    ok &= exercised("arb longest waits", arb_longest);
    ok &= exercised("steady arb longest waits", steady_longest);
    ok &= exercised("three-way arb longest waits", odd_longest);
    ok &= exercised("pool flushes of pages", pool_flushed);
    ok &= exercised("pool empty cycles", pool_empty);
    ok &= exercised("two-port pool flushes of pages", ports_flushed);
    ok &= exercised("two-port pool empty cycles", ports_empty);
    if (STRAY) begin
      ok &= exercised("pool stray frees", pool_stray);
      ok &= exercised("pool frees of the page taken", pool_reissued);
      ok &= exercised("two-port pool stray frees", ports_stray);
      ok &= exercised("two-port pool frees of the page taken", ports_reissued);
    end
    ok &= exercised("bank LOADING to READY", bank_ready);
    ok &= exercised("bank DRAINING to FREE", bank_freed);
    ok &= exercised("bank DRAINING to LOADING", bank_reloaded);
    for (int i = 0; i < 6; i++) begin
      ok &= exercised($sformatf("merge %0d checks", i), merge_checked[i]);
    end
    ok &= exercised("axi requests at the limit", axi_at_limit);
    ok &= exercised("axi quiesced cycles", axi_quiesced);
    ok &= exercised("axi interleaved bursts", axi_interleaved);
    ok &= exercised("ingress page frees", ingress_freed);
    ok &= exercised("ingress reads into the next page", ingress_moved);
    ok &= exercised("ingress flushes of pages", ingress_flushed);
    ok &= exercised("ingress drained, open page held", ingress_drained);
    ok &= exercised("egress page frees", egress_freed);
    ok &= exercised("egress flushes of a chain", egress_flushed);
    ok &= exercised("egress half-sent words", egress_split);
    ok &= exercised("a priori pops", claim_popped);
    ok &= exercised("a priori speculative takes", claim_spec);
    ok &= exercised("a priori groups waiting", claim_waited);
    ok &= exercised("a priori faults", claim_faulted);
    ok &= exercised("a priori frees beside a take", apri_freed);
    ok &= exercised("a priori reads into next page", apri_moved);
    ok &= exercised("a priori reads to writer end", apri_caught_up);
    ok &= exercised("a priori flushes of pages", apri_flushed);
    ok &= exercised("a priori frees, half pool held", apri_crowded);
    ok &= exercised("a priori pool empty cycles", apri_empty);
    if (ok) begin
      $display("PASS");
    end else begin
      $display("FAIL: a check was never exercised");
    end
    $finish;
  end

endmodule
