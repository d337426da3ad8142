// Channel load of the QR engine. We read the running job's channel buffer one
// beat a cycle, unpack the four entries of each beat into working matrix rows
// and columns, and free the buffer once the last beat is back. The reciprocal
// square root is shared here between the noise variance of beat 0 and the
// pivots of jmd_sqrd_ctrl, which never ask for it in the same cycle.
module jmd_sqrd_load
  import jmd_pkg::*;
#(
    localparam int ROWS    = NR_MAX + NT_MAX,
    localparam int ROW_W   = $clog2(ROWS),
    localparam int COL_W   = $clog2(NT_MAX),
    localparam int LOAD_W  = HBUF_BEAT_ENTRIES,
    localparam int ENTRY_W = NR_W + NT_W
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // job
    input  logic                    i_start,
    input  logic [        NR_W-1:0] i_start_nr,
    input  logic [        NT_W-1:0] i_start_nt,
    input  logic [        NR_W-1:0] i_nr,
    input  logic [         COL_W:0] i_nt,
    // channel buffer, two cycles of read latency
    output logic                    o_hbuf_rd,
    output logic [HBUF_INDEX_W-1:0] o_hbuf_rd_beat,
    input  logic [      AXI_DW-1:0] i_hbuf_rd_data,
    output logic                    o_hbuf_free,
    output logic                    o_load_done,
    // working matrix: four entries of column o_ld_col and up to three that
    // wrapped into the next column (rows 0 to 2, in slots 0 to 2)
    output logic [      LOAD_W-1:0] o_ld_valid,
    output logic [       ROW_W-1:0] o_ld_row         [LOAD_W],
    output logic [      LOAD_W-1:0] o_ld_wrap_valid,
    output logic [       COL_W-1:0] o_ld_col,
    output logic [    H_WORD_W-1:0] o_ld_data        [LOAD_W],
    output logic [    H_WORD_W-1:0] o_ld_wrap_data   [LOAD_W],
    output logic [         COL_W:0] o_cols_loaded,
    output logic [        NV_W-1:0] o_nv,
    // reciprocal square root
    input  logic                    i_pivot_rsq_valid,
    input  logic [   QR_NORM_W-1:0] i_pivot_rsq_x,
    output logic                    o_rsq_valid,
    output logic [   QR_NORM_W-1:0] o_rsq_x,
    output logic                    o_rsq_tag,
    input  logic                    i_rsq_valid,
    input  logic                    i_rsq_tag,
    output logic                    o_rsq_noise,
    output logic                    o_rsq_pivot
);

  localparam int SLOT_W = $clog2(LOAD_W);
  localparam int READ_LATENCY = 2;
  localparam logic RSQ_PIVOT = 1'b0;
  localparam logic RSQ_NOISE = 1'b1;

  if (LOAD_W != 1 << SLOT_W) begin : g_bad_build
    $error("jmd_sqrd_load expects a power of two of entries per beat");
  end

  // Channel buffer reads, one beat a cycle
  logic                    rd_valid_r;
  logic [HBUF_INDEX_W-1:0] rd_beat_r;
  logic [HBUF_INDEX_W-1:0] rd_last_r;
  logic [READ_LATENCY-1:0] ret_valid_r;
  logic [HBUF_INDEX_W-1:0] ret_beat_r    [READ_LATENCY];
  logic [     ENTRY_W-1:0] start_entries;
  logic                    free_r;
  logic                    load_done_r;

  assign start_entries = ENTRY_W'(i_start_nr) * ENTRY_W'(i_start_nt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r  <= 1'b0;
      ret_valid_r <= '0;
      free_r      <= 1'b0;
      load_done_r <= 1'b0;
    end else begin
      ret_valid_r <= {ret_valid_r[0], rd_valid_r};
      free_r      <= 1'b0;
      if (i_start) begin
        rd_valid_r  <= 1'b1;
        load_done_r <= 1'b0;
      end else if (rd_valid_r && rd_beat_r == rd_last_r) begin
        rd_valid_r <= 1'b0;
      end
      if (ret_valid_r[READ_LATENCY-1] && ret_beat_r[READ_LATENCY-1] == rd_last_r) begin
        free_r      <= 1'b1;
        load_done_r <= 1'b1;
      end
    end
  end

  // Beat 0 holds the noise variance, so the last beat is ceil(Nr Nt / 4)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_beat_r     <= '0;
      rd_last_r     <= '0;
      ret_beat_r[0] <= '0;
      ret_beat_r[1] <= '0;
    end else begin
      if (i_start) begin
        rd_beat_r <= '0;
        rd_last_r <= HBUF_INDEX_W'((start_entries + ENTRY_W'(LOAD_W - 1)) >> SLOT_W);
      end else if (rd_valid_r) begin
        rd_beat_r <= rd_beat_r + 1'b1;
      end
      ret_beat_r[0] <= rd_beat_r;
      ret_beat_r[1] <= ret_beat_r[0];
    end
  end

  assign o_hbuf_rd      = rd_valid_r;
  assign o_hbuf_rd_beat = rd_beat_r;
  assign o_hbuf_free    = free_r;
  assign o_load_done    = load_done_r;

  // Unpacking: entry j Nr + i of the block is H[i][j]. A beat holds four
  // entries, so it ends at most one column and starts the next, whose rows
  // 0 to 2 go to the wrap slots.
  logic                beat_in;
  logic                nv_in;
  logic [    NR_W-1:0] load_row_r;
  logic [     COL_W:0] load_col_r;
  logic [  LOAD_W-1:0] ld_valid_r;
  logic [   ROW_W-1:0] ld_row_r        [LOAD_W];
  logic [  LOAD_W-1:0] ld_wrap_valid_r;
  logic [   COL_W-1:0] ld_col_r;
  logic [H_WORD_W-1:0] ld_data_r       [LOAD_W];
  logic [H_WORD_W-1:0] ld_wrap_data_r  [LOAD_W];
  logic                ld_complete_r;
  logic [     COL_W:0] cols_loaded_r;
  logic [    NV_W-1:0] nv_r;

  assign beat_in = ret_valid_r[READ_LATENCY-1] && ret_beat_r[READ_LATENCY-1] != '0;
  assign nv_in   = ret_valid_r[READ_LATENCY-1] && ret_beat_r[READ_LATENCY-1] == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      load_row_r <= '0;
      load_col_r <= '0;
    end else if (beat_in) begin
      if (load_row_r + NR_W'(LOAD_W) >= i_nr) begin
        load_row_r <= load_row_r + NR_W'(LOAD_W) - i_nr;
        load_col_r <= load_col_r + 1'b1;
      end else begin
        load_row_r <= load_row_r + NR_W'(LOAD_W);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (nv_in) begin
      nv_r <= i_hbuf_rd_data[NV_W-1:0];
    end
  end

  logic [SLOT_W-1:0] slot_entry     [LOAD_W];
  logic [  NR_W-1:0] slot_row       [LOAD_W];
  logic [    NR_W:0] slot_wrap_entry[LOAD_W];

  always_comb begin
    for (int m = 0; m < LOAD_W; m++) begin
      slot_entry[m]      = SLOT_W'(m) - load_row_r[SLOT_W-1:0];
      slot_row[m]        = load_row_r + NR_W'(slot_entry[m]);
      slot_wrap_entry[m] = (NR_W + 1)'(m) + (NR_W + 1)'(i_nr) - (NR_W + 1)'(load_row_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld_valid_r      <= '0;
      ld_wrap_valid_r <= '0;
      ld_complete_r   <= 1'b0;
    end else begin
      ld_complete_r <= beat_in && load_row_r + NR_W'(LOAD_W) >= i_nr;
      for (int m = 0; m < LOAD_W; m++) begin
        ld_valid_r[m] <= beat_in && slot_row[m] < i_nr && load_col_r < i_nt;
        ld_wrap_valid_r[m] <= beat_in && slot_wrap_entry[m] < (NR_W + 1)'(LOAD_W) &&
            load_col_r + 1'b1 < i_nt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ld_col_r <= load_col_r[COL_W-1:0];
    for (int m = 0; m < LOAD_W; m++) begin
      ld_row_r[m]       <= ROW_W'(slot_row[m]);
      ld_data_r[m]      <= i_hbuf_rd_data[H_WORD_W*slot_entry[m]+:H_WORD_W];
      ld_wrap_data_r[m] <= i_hbuf_rd_data[H_WORD_W*slot_wrap_entry[m][SLOT_W-1:0]+:H_WORD_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      cols_loaded_r <= '0;
    end else if (ld_complete_r) begin
      cols_loaded_r <= (COL_W + 1)'(ld_col_r) + 1'b1;
    end
  end

  assign o_ld_valid      = ld_valid_r;
  assign o_ld_row        = ld_row_r;
  assign o_ld_wrap_valid = ld_wrap_valid_r;
  assign o_ld_col        = ld_col_r;
  assign o_ld_data       = ld_data_r;
  assign o_ld_wrap_data  = ld_wrap_data_r;
  assign o_cols_loaded   = cols_loaded_r;
  assign o_nv            = nv_r;

  // Reciprocal square root requests. A zero noise variance is taken as one
  // LSB, so the root stays finite.
  always_comb begin
    o_rsq_valid = i_pivot_rsq_valid;
    o_rsq_x     = i_pivot_rsq_x;
    o_rsq_tag   = RSQ_PIVOT;
    if (nv_in) begin
      o_rsq_valid = 1'b1;
      o_rsq_x     = QR_NORM_W'(i_hbuf_rd_data[NV_W-1:0]);
      o_rsq_tag   = RSQ_NOISE;
      if (i_hbuf_rd_data[NV_W-1:0] == '0) begin
        o_rsq_x = QR_NORM_W'(1);
      end
    end
  end

  assign o_rsq_noise = i_rsq_valid && i_rsq_tag == RSQ_NOISE;
  assign o_rsq_pivot = i_rsq_valid && i_rsq_tag == RSQ_PIVOT;

`ifndef SYNTHESIS
  a_rsq_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(nv_in && i_pivot_rsq_valid));

  a_no_read_after_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_done_r && !i_start |-> !o_hbuf_rd);
`endif

endmodule
