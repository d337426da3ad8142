// jmd_rot against the bit-exact model on random Q^H and samples
module tb_rot;
  import jmd_pkg::*;

  timeunit 1ns; timeprecision 10ps;

  localparam int FRAMES = 20000;
  localparam int LATENCY = (NR_MAX == 16) ? 11 : 10;
  localparam int HALF_ROWS = NT_MAX / 2;
  localparam int Z_MAX = (1 << (Z_W - 1)) - 1;

  import "DPI-C" function void rot_ref_begin(input int reduced);
  import "DPI-C" function void rot_ref_qh(
    input int k,
    input int i,
    input int re,
    input int im
  );
  import "DPI-C" function void rot_ref_y(
    input int i,
    input int re,
    input int im
  );
  import "DPI-C" function void rot_ref_run();
  import "DPI-C" function int rot_ref_z(input int level);

  typedef logic [1:0][QH_HALF_W-1:0] qh_entry_t;

  typedef struct {
    logic [CTX_W-1:0] ctx;
    logic             bank;
    logic             last;
  } read_t;

  typedef struct {
    int                             cycle;
    vec_tag_t                       tag;
    logic [NUM_LEVELS-1:0][Z_W-1:0] z;
  } expect_t;

  logic                                 clk;
  logic                                 rst_n;
  logic                                 valid_in;
  vec_tag_t                             tag_in;
  logic      [ SMP_WORD_W-1:0]          data_in;
  logic                                 qh_rd;
  logic      [      CTX_W-1:0]          qh_rd_ctx;
  logic                                 qh_rd_bank;
  logic                                 qh_rd_half;
  logic                                 qh_rd_last;
  logic      [  QH_HALF_W-1:0]          qh_rd_data;
  logic                                 valid_out;
  vec_tag_t                             tag_out;
  logic      [ NUM_LEVELS-1:0][Z_W-1:0] z_out;
  surv_t     [K_PER_CYCLE-1:0]          surv_out;

  qh_entry_t                            qh_mem      [NUM_CTX] [2];
  expect_t                              pending     [      $];
  read_t                                read_tag    [      $];
  int                                   cycle;
  int                                   errors;
  int                                   checked;
  int                                   saturated;
  int                                   edges;
  int                                   frames_sent;
  int                                   out_beat;

  initial clk = 1'b0;
  always #1.25 clk = !clk;

  jmd_rot u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_valid     (valid_in),
      .i_tag       (tag_in),
      .i_data      (data_in),
      .o_qh_rd     (qh_rd),
      .o_qh_rd_ctx (qh_rd_ctx),
      .o_qh_rd_bank(qh_rd_bank),
      .o_qh_rd_half(qh_rd_half),
      .o_qh_rd_last(qh_rd_last),
      .i_qh_rd_data(qh_rd_data),
      .o_valid     (valid_out),
      .o_tag       (tag_out),
      .o_z         (z_out),
      .o_surv      (surv_out)
  );

  function automatic logic [255:0] noise();
    logic [255:0] bits;
    for (int w = 0; w < 8; w++) begin
      bits[32*w+:32] = $urandom;
    end
    return bits;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'($urandom_range(32'(high - low)));
  endfunction

  function automatic void fail(string text);
    if (errors < 20) begin
      $display("FAIL rot: %s (cycle %0d)", text, cycle);
    end
    errors++;
  endfunction

  // A 16-bit component: full range, extremes or small values
  function automatic logic [15:0] component(int style);
    case (style)
      0: return 16'(pick(-32768, 32767));
      1: return ($urandom_range(1) == 0) ? 16'sd32767 : -16'sd32768;
      2: return 16'(pick(-64, 64));
      default: return ($urandom_range(3) == 0) ? 16'(pick(-32768, 32767)) : 16'd0;
    endcase
  endfunction

  // Steers Re z_0 to within two of a saturation limit, with the fraction
  // just below, at or above one half. Q^H row 0 is -2 on the first NR_MAX-2
  // feeds, 1 on the next and 2^-14 on the last, and y is real.
  task automatic limit_row(inout logic [QH_HALF_W-1:0] half, inout logic [NR_MAX-1:0][31:0] y);
    int target;
    int pairs;
    int share;
    int fractions[4] = '{-8193, -8192, 8191, 8192};

    target = (($urandom_range(1) == 0) ? Z_MAX : -Z_MAX) + pick(-2, 2);
    pairs  = -(target - (target & 1)) / 2;
    share  = pairs / (NR_MAX - 2);
    for (int i = 0; i < NR_MAX; i++) begin
      logic [15:0] q;
      logic [15:0] re;
      if (i < NR_MAX - 2) begin
        q  = -16'sd32768;
        re = 16'(share + ((i == 0) ? pairs - share * (NR_MAX - 2) : 0));
      end else if (i == NR_MAX - 2) begin
        q  = 16'sd16384;
        re = 16'(target & 1);
      end else begin
        q  = 16'sd1;
        re = 16'(fractions[pick(0, 3)]);
      end
      half[32*i+:32] = {16'd0, q};
      y[i] = {16'd0, re};
    end
  endtask

  task automatic make_frame(output vec_tag_t tag, output expect_t exp);
    int style;
    logic [CTX_W-1:0] ctx;
    logic bank;
    logic [NR_MAX-1:0][31:0] y;

    style = pick(0, (NR_MAX == 16) ? 4 : 3);
    tag   = vec_tag_t'(noise());
    ctx   = tag.ctx;
    bank  = tag.bank;

    rot_ref_begin(int'(NUM_CTX == 4));
    for (int h = 0; h < 2; h++) begin
      for (int r = 0; r < HALF_ROWS; r++) begin
        for (int i = 0; i < NR_MAX; i++) begin
          logic [15:0] re;
          logic [15:0] im;
          re = component(style % 4);
          im = component(style % 4);
          qh_mem[ctx][bank][h][32*(r*NR_MAX+i)+:32] = {im, re};
        end
      end
    end
    for (int i = 0; i < NR_MAX; i++) begin
      y[i] = {component(style), component(style)};
    end
    if (style == 4) begin
      limit_row(qh_mem[ctx][bank][0], y);
      edges++;
    end
    for (int i = 0; i < NR_MAX; i++) begin
      rot_ref_y(i, int'($signed(y[i][15:0])), int'($signed(y[i][31:16])));
    end
    for (int h = 0; h < 2; h++) begin
      for (int r = 0; r < HALF_ROWS; r++) begin
        for (int i = 0; i < NR_MAX; i++) begin
          logic [31:0] entry;
          entry = qh_mem[ctx][bank][h][32*(r*NR_MAX+i)+:32];
          rot_ref_qh(h * HALF_ROWS + r, i, int'($signed(entry[15:0])), int'($signed(entry[31:16])));
        end
      end
    end
    data_in <= y;
    rot_ref_run();

    exp.tag = tag;
    for (int l = 0; l < NUM_LEVELS; l++) begin
      exp.z[l] = Z_W'(rot_ref_z(l));
      if (rot_ref_z(l) == Z_MAX || rot_ref_z(l) == -Z_MAX) begin
        saturated++;
      end
    end
  endtask

  // Stimulus
  initial begin
    vec_tag_t tag;
    expect_t  exp;
    int       gap;

    rst_n = 1'b0;
    valid_in = 1'b0;
    tag_in = '0;
    data_in = '0;
    errors = 0;
    checked = 0;
    saturated = 0;
    edges = 0;
    frames_sent = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    while (frames_sent < FRAMES) begin
      make_frame(tag, exp);
      exp.cycle = cycle + 1 + LATENCY;
      pending.push_back(exp);
      read_tag.push_back('{tag.ctx, tag.bank, tag.blk_last});
      valid_in <= 1'b1;
      tag_in   <= tag;
      @(posedge clk);
      valid_in <= 1'b0;
      tag_in   <= vec_tag_t'(noise());
      data_in  <= SMP_WORD_W'({noise(), noise()});
      repeat (3) @(posedge clk);
      frames_sent++;
      gap = ($urandom_range(3) == 0) ? pick(1, 6) : 0;
      repeat (gap) @(posedge clk);
    end
    repeat (LATENCY + 4) @(posedge clk);

    if (pending.size() != 0) begin
      fail($sformatf("%0d frames never came out", pending.size()));
    end
    $display("rot: %0d frames, %0d checked, %0d saturated z, %0d near a limit, %0d errors",
             frames_sent, checked, saturated, edges, errors);
    if (errors == 0 && checked == FRAMES && saturated > 0 && (NR_MAX != 16 || edges > 0)) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL rot");
      $fatal(1);
    end
  end

  // Q^H store: half 0 in the frame's first cycle, half 1 in the next, data
  // one cycle later and held until the next read
  initial begin
    int    read_step;
    read_t tag;

    cycle = 0;
    read_step = 0;
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
      if (rst_n && qh_rd) begin
        if (read_step == 0) begin
          if (read_tag.size() == 0) begin
            fail("Q^H read without a frame");
            tag = '{'0, 1'b0, 1'b0};
          end else begin
            tag = read_tag.pop_front();
          end
        end
        if (!(read_step == 0 ? valid_in : !valid_in) || qh_rd_ctx != tag.ctx ||
            qh_rd_bank != tag.bank || qh_rd_half != 1'(read_step) ||
            qh_rd_last != (read_step == 1 && tag.last)) begin
          fail($sformatf("Q^H read %0d does not match the frame", read_step));
        end
        qh_rd_data <= qh_mem[qh_rd_ctx][qh_rd_bank][qh_rd_half];
        read_step = 1 - read_step;
      end else if (rst_n && read_step == 1) begin
        fail("Q^H half 1 not read in the second cycle");
        read_step = 0;
      end
    end
  end

  // Scoreboard
  initial begin
    expect_t exp;

    out_beat = FRAME;
    forever begin
      @(posedge clk);
      if (rst_n && valid_out) begin
        out_beat = 0;
        if (pending.size() == 0) begin
          fail("output without a frame");
        end else begin
          exp = pending.pop_front();
          checked++;
          if (cycle != exp.cycle) begin
            fail($sformatf("latency off by %0d", cycle - exp.cycle));
          end
          if (tag_out != exp.tag) begin
            fail("tag mismatch");
          end
          for (int l = 0; l < NUM_LEVELS; l++) begin
            if (z_out[l] != exp.z[l]) begin
              fail($sformatf(
                   "z[%0d]: got %0d, expected %0d",
                   l,
                   int'($signed(
                       z_out[l]
                   )),
                   int'($signed(
                       exp.z[l]
                   ))
                   ));
            end
          end
        end
      end
      if (rst_n && out_beat < FRAME) begin
        for (int s = 0; s < K_PER_CYCLE; s++) begin
          if (surv_out[s] != ((out_beat == 0 && s == 0) ? surv_t'({1'b1, {($bits(
                  surv_t
              ) - 1) {1'b0}}}) : surv_t'(0))) begin
            fail($sformatf("root survivor %0d wrong on beat %0d", s, out_beat));
          end
        end
        out_beat++;
      end
    end
  end

endmodule
