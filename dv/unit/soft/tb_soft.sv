// jmd_soft against the bit-exact model on random sorted lists and a priori LLRs
module tb_soft;
  import jmd_pkg::*;

  timeunit 1ns; timeprecision 10ps;

  localparam int FRAMES = 20000;
  localparam int LATENCY = 10;
  localparam int LANES = K_PER_CYCLE;
  localparam logic [METRIC_W-1:0] METRIC_TOP = '1;

  import "DPI-C" function void soft_ref_begin(
    input int reduced,
    input int nt,
    input int mod,
    input int k,
    input int clamp,
    input int scale_m,
    input int scale_s
  );
  import "DPI-C" function void soft_ref_perm(
    input int k,
    input int user
  );
  import "DPI-C" function void soft_ref_surv(
    input int index,
    input int valid,
    input int metric
  );
  import "DPI-C" function void soft_ref_sym(
    input int index,
    input int level,
    input int sym
  );
  import "DPI-C" function void soft_ref_apriori(
    input int n,
    input int value
  );
  import "DPI-C" function int soft_ref_run();
  import "DPI-C" function int soft_ref_llr(input int n);
  import "DPI-C" function int soft_ref_release_llr(input int n);
  import "DPI-C" function int soft_ref_named(input int n);
  import "DPI-C" function int soft_ref_tie();
  import "DPI-C" function int soft_ref_reordered();
  import "DPI-C" function int soft_ref_new_decision();

  typedef logic [LLR_PER_VEC-1:0][LLR_W-1:0] apr_vec_t;

  typedef struct {
    int        cycle;
    soft_vec_t vec;
    soft_vec_t release_vec;
    logic      zero_apriori;
  } expect_t;

  logic                        clk;
  logic                        rst_n;
  logic                        valid_in;
  vec_tag_t                    tag_in;
  surv_t     [K_PER_CYCLE-1:0] surv_in;
  logic                        apr_valid_in;
  apr_vec_t                    apr_in;
  logic                        soft_rd;
  logic      [      CTX_W-1:0] soft_rd_ctx;
  logic                        soft_rd_bank;
  logic                        soft_rd_last;
  soft_par_t                   soft_rd_data;
  logic                        valid_out;
  soft_vec_t                   vec_out;

  surv_t                       list          [K_MAX];
  soft_par_t                   par;
  expect_t                     pending       [    $];
  int                          cycle;
  int                          errors;
  int                          checked;
  int                          clamped;
  int                          saturated;
  int                          unnamed;
  int                          unnamed_llrs;
  int                          apr_frames;
  int                          apr_kinds     [    8];
  int                          ties;
  int                          reordered;
  int                          new_decisions;
  int                          extrinsic;
  int                          frames_sent;
  int                          beat;
  int                          gap;
  logic                        rd_seen;
  soft_par_t                   rd_par;
  logic                        head_seen;
  vec_tag_t                    head_tag_r;

  initial clk = 1'b0;
  always #1.25 clk = !clk;

  jmd_soft u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_valid       (valid_in),
      .i_tag         (tag_in),
      .i_surv        (surv_in),
      .i_apr_valid   (apr_valid_in),
      .i_apr_llr     (apr_in),
      .o_soft_rd     (soft_rd),
      .o_soft_rd_ctx (soft_rd_ctx),
      .o_soft_rd_bank(soft_rd_bank),
      .o_soft_rd_last(soft_rd_last),
      .i_soft_rd_data(soft_rd_data),
      .o_valid       (valid_out),
      .o_vec         (vec_out)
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

  function automatic int odd_symbol(int pam);
    return 2 * pick(0, pam - 1) - (pam - 1);
  endfunction

  function automatic void fail(string text);
    if (errors < 20) begin
      $display("FAIL soft: %s (cycle %0d)", text, cycle);
    end
    errors++;
  endfunction

  // A priori LLR of a kind: 0, any value, small, saturated, a mix of these,
  // or all +127, all -127 or all -128
  function automatic int apriori_value(int kind);
    int extreme[3] = '{127, -127, -128};
    case (kind)
      0: return 0;
      1: return pick(-128, 127);
      2: return pick(-8, 8);
      3: return extreme[pick(0, 2)];
      4: return apriori_value(pick(0, 3));
      5: return 127;
      6: return -127;
      default: return -128;
    endcase
  endfunction

  // One random frame: mode, sorted list, soft parameters, a priori LLRs and
  // the expected LLRs. Styles 4 to 6 take a scale of one, so that D_i is the
  // distance or half of it. Style 4 makes metric ties likely with small
  // distances and small a priori LLRs, style 5 spreads the distances over the
  // whole range of D_i, and style 6 puts them at the saturation of D_i.
  task automatic make_frame(output vec_tag_t tag, output apr_vec_t apr, output expect_t exp);
    int nt;
    int mod;
    int kval;
    int pam;
    int valid_count;
    int style;
    int metric;
    int step;
    int count;
    int kind;
    int perm[$];

    nt = pick(1, NT_MAX);
    mod = pick(0, 2);
    kval = (K_MAX == 16) ? (4 << pick(0, 2)) : (4 << pick(0, 1));
    pam = 2 << mod;
    valid_count = ($urandom_range(3) == 0) ? pick(1, kval) : kval;
    style = pick(0, 6);

    tag = vec_tag_t'(noise());
    tag.nt = NT_W'(nt);
    tag.mod = mod_e'(mod);
    tag.k = kmode_e'(kval == 4 ? K_4 : (kval == 8 ? K_8 : K_16));

    // Decision first, then survivors sharing its symbols with some chance
    metric = (pick(0, 3) == 0) ? pick(0, 3) : pick(0, 32'(METRIC_TOP));
    for (int i = 0; i < K_MAX; i++) begin
      list[i] = surv_t'(noise());
      list[i].valid = i < valid_count;
      if (i < valid_count) begin
        list[i].metric = METRIC_W'(metric);
        for (int l = 0; l < NUM_LEVELS; l++) begin
          if (l >= 2 * nt) begin
            list[i].sym[l] = '0;
          end else if (i > 0 && (style == 0 || pick(0, 99) < 60)) begin
            list[i].sym[l] = list[0].sym[l];
          end else begin
            list[i].sym[l] = SYM_W'(odd_symbol(pam));
          end
        end
        case (style)
          4: step = pick(0, 3);
          5: step = pick(0, 6000);
          6: step = (i == 0) ? pick(16360, 16385) : pick(0, 3);
          default:
          case (pick(
              0, 4
          ))
            0: step = 0;
            1: step = pick(0, 63);
            2: step = pick(0, 4095);
            3: step = pick(0, 1 << 18);
            default: step = pick(0, 1 << 21);
          endcase
        endcase
        metric += step;
        if (metric > 32'(METRIC_TOP)) begin
          metric = 32'(METRIC_TOP);
        end
      end
    end

    // Soft parameters: a realistic scale or any field value. Now and then a
    // stream repeats the user of another, so that user must get zero LLRs.
    for (int k = 0; k < nt; k++) begin
      perm.push_back(k);
    end
    perm.shuffle();
    if (nt > 1 && pick(0, 7) == 0) begin
      int from;
      int to;
      from = pick(0, nt - 1);
      to = (from + pick(1, nt - 1)) % nt;
      perm[to] = perm[from];
      unnamed++;
    end
    par = soft_par_t'(noise());
    for (int k = 0; k < nt; k++) begin
      par.perm[k] = NT_W'(perm[k]);
    end
    if (style == 1) begin
      par.scale_m = SCALE_M_W'(pick(0, (1 << SCALE_M_W) - 1));
      par.scale_s = SCALE_S_W'(pick(0, (1 << SCALE_S_W) - 1));
    end else if (style >= 4) begin
      par.scale_m = SCALE_M_W'(1);
      par.scale_s = SCALE_S_W'(style == 6);
    end else begin
      int y1;
      y1 = pick(16384, 32768);
      par.scale_m = SCALE_M_W'(((longint'(y1) * y1) >> 14) * pick(0, 255));
      par.scale_s = SCALE_S_W'(52 - 2 * pick(0, 19));
    end
    par.clamp = CLAMP_W'(pick(0, LLR_MAX));

    // A priori LLRs in output order, zero above the vector's own
    kind = (style != 5 && style >= 4 && pick(0, 1) == 0) ? 2 : pick(0, 7);
    apr_kinds[kind]++;
    apr = '0;
    for (int n = 0; n < 2 * nt * (mod + 1); n++) begin
      apr[n] = LLR_W'(apriori_value(kind));
    end
    exp.zero_apriori = apr == '0;
    if (!exp.zero_apriori) begin
      apr_frames++;
    end

    // Model
    soft_ref_begin(int'(NUM_CTX == 4), nt, mod, kval, int'(par.clamp), int'(par.scale_m),
                   int'(par.scale_s));
    for (int k = 0; k < nt; k++) begin
      soft_ref_perm(k, int'(par.perm[k]));
    end
    for (int i = 0; i < K_MAX; i++) begin
      soft_ref_surv(i, int'(list[i].valid), int'(list[i].metric));
      for (int l = 0; l < NUM_LEVELS; l++) begin
        soft_ref_sym(i, l, int'($signed(list[i].sym[l])));
      end
    end
    for (int n = 0; n < 2 * nt * (mod + 1); n++) begin
      soft_ref_apriori(n, int'($signed(apr[n])));
    end
    count = soft_ref_run();
    if (count < 0) begin
      fail("model rejected the frame");
    end
    ties += soft_ref_tie();
    reordered += soft_ref_reordered();
    new_decisions += soft_ref_new_decision();

    // The a priori model gives CLAMP to the LLRs of a user that no stream
    // names, where the release model and this unit give zero, so those LLRs
    // are taken from the release model.
    exp.vec.tag = tag;
    exp.vec.llr = '0;
    exp.release_vec = exp.vec;
    for (int n = 0; n < count; n++) begin
      exp.release_vec.llr[n] = LLR_W'(soft_ref_release_llr(n));
      if (soft_ref_named(n) == 0) begin
        exp.vec.llr[n] = exp.release_vec.llr[n];
        unnamed_llrs++;
        continue;
      end
      exp.vec.llr[n] = LLR_W'(soft_ref_llr(n));
      if (soft_ref_llr(n) != soft_ref_release_llr(n)) begin
        extrinsic++;
      end
      if (soft_ref_llr(n) == int'(par.clamp) || soft_ref_llr(n) == -int'(par.clamp)) begin
        clamped++;
      end
      if (soft_ref_llr(n) == LLR_MAX || soft_ref_llr(n) == -LLR_MAX) begin
        saturated++;
      end
    end
  endtask

  // Stimulus: frames at random spacing of four cycles or more
  initial begin
    vec_tag_t tag;
    apr_vec_t apr;
    expect_t  exp;
    logic     all_kinds;

    rst_n = 1'b0;
    valid_in = 1'b0;
    tag_in = '0;
    surv_in = '0;
    apr_valid_in = 1'b0;
    apr_in = '0;
    errors = 0;
    checked = 0;
    clamped = 0;
    saturated = 0;
    unnamed = 0;
    unnamed_llrs = 0;
    apr_frames = 0;
    apr_kinds = '{default: 0};
    ties = 0;
    reordered = 0;
    new_decisions = 0;
    extrinsic = 0;
    frames_sent = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    while (frames_sent < FRAMES) begin
      make_frame(tag, apr, exp);
      exp.cycle = cycle + 1 + LATENCY;
      pending.push_back(exp);
      for (beat = 0; beat < FRAME; beat++) begin
        valid_in <= beat == 0;
        tag_in <= (beat == 0) ? tag : vec_tag_t'(noise());
        apr_valid_in <= beat == 0;
        apr_in <= (beat == 0) ? apr : apr_vec_t'({noise(), noise()});
        for (int lane = 0; lane < LANES; lane++) begin
          surv_in[lane] <= list[beat*LANES+lane];
        end
        @(posedge clk);
      end
      frames_sent++;
      gap = ($urandom_range(3) == 0) ? pick(1, 6) : 0;
      for (int g = 0; g < gap; g++) begin
        valid_in <= 1'b0;
        surv_in <= (K_PER_CYCLE * $bits(surv_t))'({noise(), noise()});
        apr_valid_in <= 1'b0;
        apr_in <= apr_vec_t'({noise(), noise()});
        @(posedge clk);
      end
    end
    valid_in <= 1'b0;
    apr_valid_in <= 1'b0;
    repeat (LATENCY + 4) @(posedge clk);

    if (pending.size() != 0) begin
      fail($sformatf("%0d frames never came out", pending.size()));
    end
    $display("soft: %0d frames, %0d checked, %0d clamp-sized and %0d saturated LLRs, %0d errors",
             frames_sent, checked, clamped, saturated, errors);
    $display("soft: %0d frames with a user that no stream names (%0d LLRs from the release model)",
             unnamed, unnamed_llrs);
    $display(
        "soft: %0d frames with a priori LLRs, %0d with a metric tie, %0d re-sorted, %0d with a new decision",
        apr_frames, ties, reordered, new_decisions);
    $display(
        "soft: %0d LLRs changed by the a priori LLRs, frames of each kind %0d %0d %0d %0d %0d %0d %0d %0d",
        extrinsic, apr_kinds[0], apr_kinds[1], apr_kinds[2], apr_kinds[3], apr_kinds[4],
        apr_kinds[5], apr_kinds[6], apr_kinds[7]);
    all_kinds = 1'b1;
    foreach (apr_kinds[kind]) begin
      all_kinds &= apr_kinds[kind] > 0;
    end
    if (errors == 0 && checked == FRAMES && unnamed > 0 && clamped > 0 && saturated > 0 &&
        all_kinds && ties > 0 && reordered > 0 && new_decisions > 0 && extrinsic > 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL soft");
      $fatal(1);
    end
  end

  // Soft store: the read comes one cycle after the frame head, and the
  // parameters come back one cycle after the read and are random at every
  // other time, so the unit must capture them.
  always @(posedge clk) begin
    cycle      <= cycle + 1;
    rd_seen    <= soft_rd;
    head_seen  <= rst_n && valid_in;
    head_tag_r <= tag_in;
    if (rst_n && soft_rd) begin
      if (!head_seen || soft_rd_ctx != head_tag_r.ctx || soft_rd_bank != head_tag_r.bank ||
          soft_rd_last != head_tag_r.blk_last) begin
        fail("soft store read does not match the frame");
      end
      rd_par <= par;
    end
  end

  always_comb begin
    soft_rd_data = rd_seen ? rd_par : soft_par_t'({cycle, ~cycle, cycle * 7, cycle});
  end

  // Scoreboard
  initial
    forever begin
      @(posedge clk);
      if (rst_n && valid_out) begin
        if (pending.size() == 0) begin
          fail("output without a frame");
        end else begin
          expect_t exp;
          exp = pending.pop_front();
          checked++;
          if (cycle != exp.cycle) begin
            fail($sformatf("latency off by %0d", cycle - exp.cycle));
          end
          if (vec_out.tag != exp.vec.tag) begin
            fail("tag mismatch");
          end
          if (exp.zero_apriori && vec_out.llr != exp.release_vec.llr) begin
            fail("a priori LLRs of 0 give other LLRs than the release model");
          end
          for (int n = 0; n < LLR_PER_VEC; n++) begin
            if (vec_out.llr[n] != exp.vec.llr[n]) begin
              fail($sformatf(
                   "nt %0d mod %0d LLR %0d: got %0d, expected %0d",
                   int'(exp.vec.tag.nt),
                   int'(exp.vec.tag.mod),
                   n,
                   int'($signed(
                       vec_out.llr[n]
                   )),
                   int'($signed(
                       exp.vec.llr[n]
                   ))
                   ));
            end
          end
        end
      end
    end

  initial begin
    cycle     = 0;
    rd_seen   = 1'b0;
    head_seen = 1'b0;
  end

endmodule
