// Ring, descriptor slots and channel buffer of one job-queue context. Two
// descriptors are read ahead and retired in ring order, which binds the mode,
// sequence number and epoch, and the oldest bound one has its channel block
// fetched and is offered as a job once every beat is in. One read request is
// presented at a time, channel pieces before descriptors, and it is held back
// for a cycle after each grant.
module jmd_jobq_ctx
  import jmd_pkg::*;
#(
    parameter  int CTX         = 0,
    parameter  int RAM_ADDR_W  = 10,
    localparam int BEAT_BYTES  = AXI_DW / 8,
    localparam int BEAT_ADDR_W = AXI_AW - $clog2(BEAT_BYTES),
    localparam int LEN_W       = 8,
    localparam int HBUF_BEAT_W = HBUF_INDEX_W,
    localparam int RING_IDX_W  = 16,
    localparam int RING_SIZE_W = 4,
    localparam int FAULT_W     = 4
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // ring and configuration
    input  logic       [BEAT_ADDR_W-1:0] i_ring_base,
    input  logic       [RING_SIZE_W-1:0] i_ring_size,
    input  logic       [ RING_IDX_W-1:0] i_ring_prod,
    output logic       [ RING_IDX_W-1:0] o_ring_cons,
    input  mode_t                        i_cfg_active,
    input  mode_t                        i_cfg_pending,
    input  logic                         i_cfg_pending_valid,
    input  logic       [ RING_IDX_W-1:0] i_cfg_pending_idx,
    output logic                         o_cfg_apply,
    input  ctx_state_e                   i_state,
    input  logic       [    EPOCH_W-1:0] i_epoch,
    input  logic                         i_flush,
    // read request
    output logic                         o_req_valid,
    output logic       [BEAT_ADDR_W-1:0] o_req_addr,
    output logic       [      LEN_W-1:0] o_req_len,
    output logic                         o_req_desc,
    output logic                         o_req_slot,
    output logic       [ RAM_ADDR_W-1:0] o_req_ram_addr,
    input  logic                         i_req_grant,
    // read data of this context
    input  logic                         i_beat_valid,
    input  logic                         i_beat_desc,
    input  logic                         i_beat_slot,
    input  logic                         i_beat_error,
    input  logic                         i_beat_drop,
    input  logic       [BEAT_ADDR_W-1:0] i_desc_addr,
    input  logic       [  BLK_LEN_W-1:0] i_desc_len,
    input  logic                         i_desc_apri,
    input  logic                         i_desc_bad,
    // job
    output logic                         o_job_valid,
    output logic                         o_job_full,
    output qr_job_t                      o_job,
    output logic       [  BLK_LEN_W-1:0] o_job_len,
    input  logic                         i_job_grant,
    input  logic                         i_hbuf_free,
    output logic                         o_hold,
    output logic                         o_desc_unchecked,
    output logic       [    FAULT_W-1:0] o_fault_set
);

  localparam int SLOTS = 2;
  localparam int PAGE_BYTES = 4096;
  localparam int PAGE_BEATS = PAGE_BYTES / BEAT_BYTES;
  localparam int PAGE_BEAT_W = $clog2(PAGE_BEATS);
  localparam int ROOM_W = PAGE_BEAT_W + 1;
  localparam logic [ROOM_W-1:0] BEATS_PER_4K = ROOM_W'(PAGE_BEATS);
  localparam int ENTRY_SHIFT = $clog2(HBUF_BEAT_ENTRIES);
  localparam int FAULT_AXI = 0;
  localparam int FAULT_DESC = 1;
  localparam int FAULT_RING = 2;
  localparam int FAULT_LEN = 3;
  localparam int STATE_W = 2;

  // Slot states
  localparam logic [STATE_W-1:0] SLOT_EMPTY = STATE_W'(0);
  localparam logic [STATE_W-1:0] SLOT_READING = STATE_W'(1);
  localparam logic [STATE_W-1:0] SLOT_ARRIVED = STATE_W'(2);
  localparam logic [STATE_W-1:0] SLOT_BOUND = STATE_W'(3);

  // Buffer states
  localparam logic [STATE_W-1:0] BUF_FREE = STATE_W'(0);
  localparam logic [STATE_W-1:0] BUF_FILL = STATE_W'(1);
  localparam logic [STATE_W-1:0] BUF_FULL = STATE_W'(2);
  localparam logic [STATE_W-1:0] BUF_HELD = STATE_W'(3);

  localparam logic [RAM_ADDR_W-1:0] RAM_BASE = RAM_ADDR_W'(CTX * HBUF_BEATS);

  // Beats of a channel block: 16 bytes of noise variance, then Nr x Nt words
  function automatic logic [HBUF_BEAT_W-1:0] block_beats(logic [NR_W-1:0] nr, logic [NT_W-1:0] nt);
    logic [NR_W+NT_W-1:0] entries;
    entries = (NR_W + NT_W)'(nr) * (NR_W + NT_W)'(nt);
    return HBUF_BEAT_W'(((entries + (NR_W + NT_W)'(HBUF_BEAT_ENTRIES - 1)) >> ENTRY_SHIFT) + 1'b1);
  endfunction

  // Ring indices
  logic  [ RING_IDX_W-1:0] prod_r;
  logic  [ RING_IDX_W-1:0] prod_ok_r;
  logic  [ RING_IDX_W-1:0] cons_r;
  logic  [ RING_IDX_W-1:0] fetch_r;
  logic  [ RING_IDX_W-1:0] ring_dist;
  logic  [   RING_IDX_W:0] ring_room;
  logic  [ RING_IDX_W-1:0] ring_mask;
  logic                    ring_ok;
  logic  [      SEQ_W-1:0] seq_r;

  // Descriptor slots
  logic  [    STATE_W-1:0] slot_state_r  [SLOTS];
  logic  [BEAT_ADDR_W-1:0] slot_addr_r   [SLOTS];
  logic  [  BLK_LEN_W-1:0] slot_len_r    [SLOTS];
  logic  [      SLOTS-1:0] slot_bad_r;
  logic  [      SLOTS-1:0] slot_apri_r;
  mode_t                   slot_mode_r   [SLOTS];
  logic  [      SEQ_W-1:0] slot_seq_r    [SLOTS];
  logic  [    EPOCH_W-1:0] slot_epoch_r  [SLOTS];
  logic                    head_r;
  logic                    alloc_r;
  logic                    retire_r;

  // Retirement
  logic                    retired_r;
  logic                    pending_hit_r;
  logic                    apply_r;
  logic                    retire;
  logic                    retire_good;
  logic                    retire_bad;
  mode_t                   bound_mode;
  logic                    unchecked;
  logic                    unchecked_r;

  // Channel buffer
  logic  [    STATE_W-1:0] buf_state_r;
  logic                    buf_failed_r;
  logic  [HBUF_BEAT_W-1:0] recv_r;
  logic  [HBUF_BEAT_W-1:0] blk_beats_r;
  logic  [HBUF_BEAT_W-1:0] chan_left_r;
  logic  [HBUF_BEAT_W-1:0] chan_offset_r;
  logic  [BEAT_ADDR_W-1:0] chan_addr_r;
  logic  [     ROOM_W-1:0] chan_room;
  logic  [HBUF_BEAT_W-1:0] chan_piece;
  logic                    fill_start;
  logic                    job_take;

  // Request
  logic                    cand_valid_r;
  logic                    cand_desc_r;
  logic                    cand_slot_r;
  logic  [BEAT_ADDR_W-1:0] cand_addr_r;
  logic  [      LEN_W-1:0] cand_len_r;
  logic  [ RAM_ADDR_W-1:0] cand_ram_r;
  logic                    granted_r;
  logic                    desc_open;
  logic  [BEAT_ADDR_W-1:0] desc_addr_r;
  logic                    desc_wrap;

  // Context condition
  logic                    faulted_r;
  logic                    running;
  logic                    running_r;
  logic                    reading;
  logic                    resetting;
  logic                    beat_take;
  logic                    beat_fail;
  logic                    chan_beat;
  logic                    desc_arrive;
  logic                    ring_fault;

  assign running = i_state == CTX_RUNNING;
  assign reading = running && !faulted_r && !i_flush;
  assign resetting = i_state == CTX_RESETTING;

  // Read data
  // Data for a context being reset is discarded, and so is its error.
  assign beat_take = i_beat_valid && !i_beat_drop && !resetting && !i_flush;
  assign beat_fail = beat_take && i_beat_error;
  assign chan_beat = beat_take && !i_beat_error && !i_beat_desc;
  assign desc_arrive = beat_take && !i_beat_error && i_beat_desc;

  // Ring check
  // A new producer index is taken only once it lies within the ring, so a bad
  // doorbell never lets us read past the posted descriptors.
  assign ring_dist = prod_r - cons_r;
  assign ring_room = (RING_IDX_W + 1)'(1) << i_ring_size;
  assign ring_ok = {1'b0, ring_dist} <= ring_room;
  assign ring_fault = reading && !ring_ok;
  assign ring_mask = RING_IDX_W'(ring_room - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      prod_r    <= '0;
      prod_ok_r <= '0;
    end else begin
      prod_r <= i_ring_prod;
      if (reading && ring_ok) begin
        prod_ok_r <= prod_r;
      end
    end
  end

  // In-order retirement
  // We retire at most every other cycle, so the configuration applied by one
  // descriptor is in CFG_ACTIVE before the next one is bound.
  assign retire = slot_state_r[retire_r] == SLOT_ARRIVED && !retired_r && !faulted_r &&
      !i_flush && (running || i_state == CTX_DRAINING);
  assign retire_bad = retire && slot_bad_r[retire_r];
  assign retire_good = retire && !slot_bad_r[retire_r];
  assign bound_mode = pending_hit_r ? i_cfg_pending : i_cfg_active;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      seq_r         <= '0;
      retired_r     <= 1'b0;
      pending_hit_r <= 1'b0;
      apply_r       <= 1'b0;
    end else begin
      retired_r     <= retire;
      pending_hit_r <= i_cfg_pending_valid && i_cfg_pending_idx == cons_r;
      apply_r       <= retire_good && pending_hit_r;
      if (retire_good) begin
        seq_r <= seq_r + 1'b1;
      end
    end
  end

  // RING_CONS keeps its value through the flush and is cleared once the
  // context is DISABLED. jmd_csr reads it as 0 in the first DISABLED cycle,
  // while this register still holds the old index.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_state == CTX_DISABLED) begin
      cons_r <= '0;
    end else if (retire_good) begin
      cons_r <= cons_r + 1'b1;
    end
  end

  assign o_ring_cons = cons_r;
  assign o_cfg_apply = apply_r;

  // Unchecked descriptors
  // While DRAINING the context stays busy until every descriptor read before
  // the drain is retired. A bad one is never retired, so it holds the drain
  // until its fault takes the context out of DRAINING.
  always_comb begin
    unchecked = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_state_r[s] == SLOT_READING || slot_state_r[s] == SLOT_ARRIVED) begin
        unchecked = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      unchecked_r <= 1'b0;
    end else begin
      unchecked_r <= unchecked && i_state == CTX_DRAINING;
    end
  end

  assign o_desc_unchecked = unchecked_r;

  // Channel buffer
  assign fill_start = buf_state_r == BUF_FREE && slot_state_r[head_r] == SLOT_BOUND && reading;
  assign job_take = i_job_grant && buf_state_r == BUF_FULL;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      buf_state_r  <= BUF_FREE;
      buf_failed_r <= 1'b0;
      recv_r       <= '0;
      blk_beats_r  <= '0;
    end else begin
      if (chan_beat) begin
        recv_r <= recv_r + 1'b1;
      end
      if (beat_fail && !i_beat_desc) begin
        buf_failed_r <= 1'b1;
      end
      case (buf_state_r)
        BUF_FREE: begin
          if (fill_start) begin
            buf_state_r  <= BUF_FILL;
            buf_failed_r <= 1'b0;
            recv_r       <= '0;
            blk_beats_r  <= block_beats(slot_mode_r[head_r].nr, slot_mode_r[head_r].nt);
          end
        end
        BUF_FILL: begin
          if (recv_r == blk_beats_r && !buf_failed_r) begin
            buf_state_r <= BUF_FULL;
          end
        end
        BUF_FULL: begin
          if (job_take) begin
            buf_state_r <= BUF_HELD;
          end
        end
        default: begin
          if (i_hbuf_free) begin
            buf_state_r <= BUF_FREE;
          end
        end
      endcase
    end
  end

  // Channel block pieces, split at 4 KB
  assign chan_room  = BEATS_PER_4K - ROOM_W'(chan_addr_r[PAGE_BEAT_W-1:0]);
  assign chan_piece = (ROOM_W'(chan_left_r) <= chan_room) ? chan_left_r : HBUF_BEAT_W'(chan_room);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      chan_left_r <= '0;
    end else if (fill_start) begin
      chan_left_r <= block_beats(slot_mode_r[head_r].nr, slot_mode_r[head_r].nt);
    end else if (i_req_grant && !cand_desc_r) begin
      chan_left_r <= chan_left_r - HBUF_BEAT_W'(cand_len_r + 1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_start) begin
      chan_addr_r   <= slot_addr_r[head_r];
      chan_offset_r <= '0;
    end else if (i_req_grant && !cand_desc_r) begin
      chan_addr_r   <= {chan_addr_r[BEAT_ADDR_W-1:PAGE_BEAT_W] + 1'b1, PAGE_BEAT_W'(0)};
      chan_offset_r <= chan_offset_r + HBUF_BEAT_W'(cand_len_r + 1'b1);
    end
  end

  // Descriptor slots
  assign desc_open = slot_state_r[alloc_r] == SLOT_EMPTY && prod_ok_r != fetch_r;
  assign desc_wrap = (fetch_r & ring_mask) == ring_mask;

  // Next descriptor address
  // We step the address instead of adding the ring offset to the base. The
  // base only changes while the context is disabled, and the fetch index is 0
  // then, so the register follows the base there.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_state == CTX_DISABLED) begin
      desc_addr_r <= i_ring_base;
    end else if (i_req_grant && cand_desc_r) begin
      desc_addr_r <= desc_wrap ? i_ring_base : desc_addr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_state_r[s] <= SLOT_EMPTY;
      end
      head_r   <= 1'b0;
      alloc_r  <= 1'b0;
      retire_r <= 1'b0;
      fetch_r  <= '0;
    end else begin
      if (i_req_grant && cand_desc_r) begin
        slot_state_r[alloc_r] <= SLOT_READING;
        alloc_r               <= !alloc_r;
        fetch_r               <= fetch_r + 1'b1;
      end
      if (desc_arrive) begin
        slot_state_r[i_beat_slot] <= SLOT_ARRIVED;
      end
      if (retire_good) begin
        slot_state_r[retire_r] <= SLOT_BOUND;
        retire_r               <= !retire_r;
      end
      if (job_take) begin
        slot_state_r[head_r] <= SLOT_EMPTY;
        head_r               <= !head_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (desc_arrive) begin
      slot_addr_r[i_beat_slot] <= i_desc_addr;
      slot_len_r[i_beat_slot]  <= i_desc_len;
      slot_bad_r[i_beat_slot]  <= i_desc_bad;
      slot_apri_r[i_beat_slot] <= i_desc_apri;
    end
    if (retire_good) begin
      slot_mode_r[retire_r]      <= bound_mode;
      slot_mode_r[retire_r].apri <= slot_apri_r[retire_r];
      slot_seq_r[retire_r]       <= seq_r;
      slot_epoch_r[retire_r]     <= i_epoch;
    end
  end

  // Read request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      cand_valid_r <= 1'b0;
      granted_r    <= 1'b0;
    end else begin
      cand_valid_r <= chan_left_r != '0 || desc_open;
      granted_r    <= i_req_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (chan_left_r != '0) begin
      cand_desc_r <= 1'b0;
      cand_addr_r <= chan_addr_r;
      cand_len_r  <= LEN_W'(chan_piece - 1'b1);
      cand_ram_r  <= RAM_BASE + RAM_ADDR_W'(chan_offset_r);
    end else begin
      cand_desc_r <= 1'b1;
      cand_addr_r <= desc_addr_r;
      cand_len_r  <= '0;
      cand_ram_r  <= RAM_BASE;
    end
    cand_slot_r <= alloc_r;
  end

  assign o_req_valid = cand_valid_r && !granted_r && reading;
  assign o_req_addr = cand_addr_r;
  assign o_req_len = cand_len_r;
  assign o_req_desc = cand_desc_r;
  assign o_req_slot = cand_slot_r;
  assign o_req_ram_addr = cand_ram_r;

  // Faults
  assign o_fault_set[FAULT_AXI] = beat_fail;
  assign o_fault_set[FAULT_DESC] = retire_bad;
  assign o_fault_set[FAULT_RING] = ring_fault;
  // Length errors come from jmd_sched
  assign o_fault_set[FAULT_LEN] = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      faulted_r <= 1'b0;
    end else if (o_fault_set != '0) begin
      faulted_r <= 1'b1;
    end
  end

  // Job
  // The offer follows the state a cycle late, so it can outlast RUNNING by one
  // cycle. jmd_sched checks the state itself before it grants, so that cycle
  // is never acted on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= running;
    end
  end

  assign o_job_full = buf_state_r == BUF_FULL;
  assign o_job_valid = o_job_full && running_r && !faulted_r;
  assign o_job.ctx = CTX_W'(CTX);
  assign o_job.epoch = slot_epoch_r[head_r];
  assign o_job.seq = slot_seq_r[head_r];
  assign o_job.bank = slot_seq_r[head_r][0];
  assign o_job.mode = slot_mode_r[head_r];
  assign o_job_len = slot_len_r[head_r];
  // A draining context never gets its offered job granted, so the offer alone
  // must not hold up the drain. The offer drops one cycle into DRAINING.
  assign o_hold = o_job_valid || buf_state_r == BUF_HELD;

`ifndef SYNTHESIS
  a_grant_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_grant |-> o_req_valid);
  a_fill_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_start |-> block_beats(
      slot_mode_r[head_r].nr, slot_mode_r[head_r].nt
  ) <= HBUF_BEAT_W'(HBUF_BEATS));
  a_recv_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      buf_state_r == BUF_FILL |-> recv_r <= blk_beats_r);
  a_desc_in_reading_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      desc_arrive |-> slot_state_r[i_beat_slot] == SLOT_READING);
  a_job_grant_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_grant |-> o_job_full);
  a_job_grant_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_grant |-> $past(running));
  a_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hbuf_free |-> buf_state_r == BUF_HELD);
  a_desc_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_state != CTX_DISABLED |->
      desc_addr_r == i_ring_base + BEAT_ADDR_W'(fetch_r & ring_mask));
  a_disabled_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_state == CTX_DISABLED && !$past(
      i_flush
  ) |-> fetch_r == '0);
  a_head_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      buf_state_r inside {BUF_FILL, BUF_FULL} |-> slot_state_r[head_r] == SLOT_BOUND);
  a_drain_flush_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush && i_state == CTX_DRAINING |-> !unchecked);
`endif

endmodule
