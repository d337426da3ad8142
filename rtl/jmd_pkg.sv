// Juvisy-MUD shared parameters and types
package jmd_pkg;

  // Build parameters
`ifdef JMD_REDUCED
  localparam int NUM_CTX = 4;
  localparam int NR_MAX = 8;
  localparam int NT_MAX = 4;
  localparam int K_MAX = 8;
  localparam int QR_CMUL = 4;
`else
  localparam int NUM_CTX = 16;
  localparam int NR_MAX = 16;
  localparam int NT_MAX = 8;
  localparam int K_MAX = 16;
  localparam int QR_CMUL = 16;
`endif

  localparam int NUM_LEVELS = 2 * NT_MAX;
  localparam int ROT_CMUL = NT_MAX * NR_MAX / 4;
  localparam int FRAME = 4;
  localparam int GROUP_MAX = 16;
  localparam int K_PER_CYCLE = K_MAX / FRAME;

  localparam int CTX_W = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int NR_W = 5;
  localparam int NT_W = 4;
  localparam int EPOCH_W = 4;
  localparam int SEQ_W = 4;
  localparam int GRP_LEN_W = 5;
  localparam int BLK_LEN_W = 16;
  localparam int LVL_W = (NUM_LEVELS > 1) ? $clog2(NUM_LEVELS) : 1;
  localparam int KIDX_W = $clog2(K_MAX);

  // Arithmetic formats
  localparam int SAMPLE_W = 16;  // y and H components, LSB 2^-11
  localparam int NV_W = 32;  // noise variance, LSB 2^-22
  localparam int Q_W = 16;  // Q^H components, LSB 2^-14
  localparam int Q_FRAC = 14;
  localparam int QR_A_W = 18;  // QR working entries, LSB 2^-11
  localparam int QR_NORM_W = 40;  // column norms, LSB 2^-22
  localparam int QR_R_W = 20;  // complex R before scaling, LSB 2^-11
  localparam int RSQ_W = 16;  // reciprocal square root mantissa, LSB 2^-14
  localparam int Z_W = 20;  // rotated z, LSB 2^-11
  localparam int R_W = 18;  // real-valued R', LSB 2^-11
  localparam int R2_W = 2 * R_W;  // r_rr squared, LSB 2^-22
  localparam int B_W = 18;  // cancelled residual b, LSB 2^-11
  localparam int METRIC_W = 22;  // partial distance, LSB 2^-16
  localparam int METRIC_SHIFT = 6;  // from 2^-22 to 2^-16
  localparam int SYM_W = 4;  // signed odd PAM symbol, -7..7
  localparam int SCALE_M_W = 25;  // LLR scale mantissa
  localparam int SCALE_S_W = 6;  // LLR scale right shift
  localparam int LLR_W = 8;
  localparam int LLR_MAX = 127;
  localparam int LLR_SCALE_W = 8;  // unsigned Q4.4
  localparam int CLAMP_W = 7;
  localparam int BITS_MAX = 6;  // bits per symbol at 64QAM
  localparam int LLR_PER_VEC = NT_MAX * BITS_MAX;

  localparam logic [METRIC_W-1:0] METRIC_SAT = '1;

  // Modulation amplitude factors 1/sqrt(2), 1/sqrt(10), 1/sqrt(42), LSB 2^-16
  localparam int AMP_W = 17;
  localparam int AMP_FRAC = 16;
  localparam logic [AMP_W-1:0] AMP_QPSK = 17'd46341;
  localparam logic [AMP_W-1:0] AMP_QAM16 = 17'd20724;
  localparam logic [AMP_W-1:0] AMP_QAM64 = 17'd10112;

  // A column whose remaining squared norm is below this is treated as zero
  localparam logic [QR_NORM_W-1:0] QR_RANK_MIN = 40'd64;

  // Stream widths
  localparam int SMP_DATA_W = 256;
  localparam int SMP_WORD_W = 32 * NR_MAX;
  localparam int LLR_DATA_W = 128;
  localparam int LLR_PER_BEAT = LLR_DATA_W / LLR_W;
  localparam int EGR_WORD_W = 256;
  localparam int CREDIT_W = 8;

  // AXI
  localparam int AXI_AW = 40;
  localparam int AXI_DW = 128;
  localparam int AXI_IDW = 3;
  localparam int AXI_TRACKERS = 8;
  localparam int AXIL_AW = 12;
  localparam int AXIL_DW = 32;

  // Memories
  localparam int SMP_PAGE_WORDS = 16;
  localparam int SMP_WORDS = NUM_CTX * 128;
  localparam int SMP_PAGES = SMP_WORDS / SMP_PAGE_WORDS;
  localparam int SMP_RSV_PAGES = 4;
  localparam int EGR_PAGE_WORDS = 16;
  localparam int EGR_WORDS = 1024;
  localparam int EGR_PAGES = EGR_WORDS / EGR_PAGE_WORDS;
  localparam int SMP_PAGE_W = $clog2(SMP_PAGES);
  localparam int EGR_PAGE_W = $clog2(EGR_PAGES);
  localparam int HBUF_BEATS = 1 + NR_MAX * NT_MAX * 32 / AXI_DW;
  localparam int QH_HALF_W = NT_MAX * NR_MAX * 32 / 2;
  localparam int STORE_W = LVL_W + 2;
  localparam int STORE_QH = 0;
  localparam int STORE_SOFT = NUM_LEVELS + 1;
  localparam int QR_CYCLES_W = 10;
  localparam int EGR_AVAIL_W = 6;
  localparam int EGR_GRP_W = 5;

  // A priori LLR buffer
  localparam int APR_PAGE_WORDS = 16;
  localparam int APR_WORDS = NUM_CTX * 128;
  localparam int APR_PAGES = APR_WORDS / APR_PAGE_WORDS;
  localparam int APR_RSV_PAGES = 6;
  localparam int APR_SHARED_PAGES = APR_PAGES - NUM_CTX * APR_RSV_PAGES;
  localparam int APR_PAGE_W = $clog2(APR_PAGES);
  localparam int APR_ENDS = 4;  // block ends queued per context
  localparam int APR_SLOTS = 128;  // delay RAM, one slot per frame
  localparam int APR_CNT_W = 16;  // wrapping count of stored beats
  localparam int APR_LLRS_W = 22;  // LLR count of an a priori block
  localparam int APR_REC_W = LLR_PER_VEC * LLR_W;  // one vector's a priori LLRs

  // Soft output with a priori LLRs
  localparam int APR_D_W = 13;  // metric distance to entry 0, in LLR units
  localparam int APR_D_MAX = 8191;
  localparam int APR_P_W = 13;  // a priori penalty, at most 6096
  localparam int APR_M_W = 14;  // a posteriori metric, at most 14287

  // Cycles from jmd_sched o_rd_valid to jmd_soft i_valid: the sample read (4),
  // the rotation and every level stage
`ifdef JMD_REDUCED
  localparam int APR_SOFT_DELAY = 4 + 10 + NUM_LEVELS * 15;
`else
  localparam int APR_SOFT_DELAY = 4 + 11 + NUM_LEVELS * 16;
`endif

  // Rotation, shared by jmd_rot and its parts
  localparam int ROT_HALF_FEEDS = NR_MAX / 2;  // multipliers on one Q^H row
  localparam int ROT_PROD_W = Q_W + SAMPLE_W + 1;  // product component, LSB 2^-25

  // Shares, in jmd_csr and jmd_sched
  // A committed context fills its bucket 1.5/256 of a slot faster than its
  // RATE. Committed rates are summed in half units (1/512 of the slots), each
  // committed context counting 2 RATE + 3, and the sum may not pass the whole
  // pipeline.
  localparam int WEIGHT_W = 5;
  localparam int WEIGHT_MIN = 1;
  localparam int WEIGHT_MAX = 16;
  localparam int RATE_W = 8;
  localparam int RATE_FULL = 1 << RATE_W;
  localparam int RATE_COMMIT_LSB = 0;
  localparam int RATE_CEIL_LSB = 16;
  localparam int RATE_MARGIN_HALVES = 3;
  localparam int RATE_SUM_MAX = 2 * RATE_FULL;
  localparam int RATE_SUM_W = $clog2(NUM_CTX * (2 * RATE_FULL + RATE_MARGIN_HALVES) + 1);
  localparam int RATE_CEIL_MARGIN = 2;
  localparam int SHARE_TIER_W = 2;  // tier of a pick in a share account
  localparam int CHST_BANKS = 2;  // channel-state banks per context

  // Egress page chains and word metadata
  // A slot of EGR_PAGE_END is a pointer that waits for the next page.
  localparam int EGR_OFFSET_W = $clog2(EGR_PAGE_WORDS);
  localparam int EGR_SLOT_W = EGR_OFFSET_W + 1;
  localparam int EGR_ADDR_W = $clog2(EGR_WORDS);
  localparam int EGR_WORDS_W = $clog2(EGR_WORDS + 1);
  localparam int EGR_PAGES_W = $clog2(EGR_PAGES + 1);
  localparam int EGR_LIMIT_W = 8;  // reserve and ceiling fields of EGR_RSV
  localparam logic [EGR_SLOT_W-1:0] EGR_PAGE_END = EGR_SLOT_W'(EGR_PAGE_WORDS);
  localparam int EGR_META_W = 3;
  localparam int EGR_META_HALF = 0;  // one beat only
  localparam int EGR_META_LAST = 1;  // last word of a block
  localparam int EGR_META_PARTIAL = 2;  // last beat not full

  // Enumerations
  typedef enum logic [1:0] {
    MOD_QPSK  = 2'd0,
    MOD_QAM16 = 2'd1,
    MOD_QAM64 = 2'd2
  } mod_e;

  typedef enum logic [1:0] {
    K_4  = 2'd0,
    K_8  = 2'd1,
    K_16 = 2'd2
  } kmode_e;

  typedef enum logic [2:0] {
    CTX_DISABLED  = 3'd0,
    CTX_RUNNING   = 3'd1,
    CTX_DRAINING  = 3'd2,
    CTX_RESETTING = 3'd3,
    CTX_FAULTED   = 3'd4
  } ctx_state_e;

  typedef enum logic [1:0] {
    BANK_FREE     = 2'd0,
    BANK_LOADING  = 2'd1,
    BANK_READY    = 2'd2,
    BANK_DRAINING = 2'd3
  } bank_state_e;

  // Run-time mode of one context, bound to each block
  typedef struct packed {
    logic [NR_W-1:0] nr;
    logic [NT_W-1:0] nt;
    mod_e mod;
    kmode_e k;
    logic [LLR_SCALE_W-1:0] llr_scale;
    logic [CLAMP_W-1:0] clamp;
    logic apri;
  } mode_t;

  // Tag that travels with every issued vector
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic bank;
    logic [EPOCH_W-1:0] epoch;
    logic [SEQ_W-1:0] seq;
    logic grp_first;
    logic grp_last;
    logic blk_last;
    logic [NT_W-1:0] nt;
    mod_e mod;
    kmode_e k;
    logic apri;
  } vec_tag_t;

  // One K-best survivor
  typedef struct packed {
    logic valid;
    logic [METRIC_W-1:0] metric;
    logic [NUM_LEVELS-1:0][SYM_W-1:0] sym;
  } surv_t;

  // Group at the head of a context's sample queue
  typedef struct packed {
    logic [GRP_LEN_W-1:0] len;
    logic blk_last;
  } grp_desc_t;

  // QR job, bound at descriptor prefetch
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [EPOCH_W-1:0] epoch;
    logic [SEQ_W-1:0] seq;
    logic bank;
    mode_t mode;
  } qr_job_t;

  // Per-bank summary that the scheduler reads
  typedef struct packed {
    bank_state_e state;
    logic [SEQ_W-1:0] seq;
    logic [BLK_LEN_W-1:0] len;
    mode_t mode;
  } bank_info_t;

  // One real row of R' for a level stage
  typedef struct packed {
    logic [NUM_LEVELS-1:0][R_W-1:0] u;
    logic [R_W-1:0] rd;
    logic [R2_W-1:0] rd2;
  } r_row_t;

  // Soft-output parameters of a bank
  typedef struct packed {
    logic [NT_MAX-1:0][NT_W-1:0] perm;
    logic [SCALE_M_W-1:0] scale_m;
    logic [SCALE_S_W-1:0] scale_s;
    logic [CLAMP_W-1:0] clamp;
  } soft_par_t;

  // Soft output of one vector
  typedef struct packed {
    vec_tag_t tag;
    logic [LLR_PER_VEC-1:0][LLR_W-1:0] llr;
  } soft_vec_t;

  // Sorted QR engine and its job queue
  localparam int H_WORD_W = 2 * SAMPLE_W;  // one complex entry of a channel block
  localparam int HBUF_BEAT_ENTRIES = AXI_DW / H_WORD_W;  // entries in a channel buffer beat
  localparam int HBUF_INDEX_W = 6;  // beat index into a channel buffer
  localparam int RSQ_SH_W = 6;  // normalizing shift of the reciprocal square root
  localparam int QR_Y1_W = RSQ_W + 3;  // y1 scaled by up to 2^3 for the lanes
  localparam int QR_SHIFT_W = 3;  // rounding position of a lane product
  localparam int QR_CHUNKS = 3;  // row chunks of the working matrix
  localparam int QR_CHUNK_W = 2;
  localparam int QR_SUM_W = 40;  // lane product sums
  localparam int QR_ACC_W = 42;  // column reductions
  localparam int QR_WRITES = STORE_SOFT + 2;  // store entries of a job, Q^H in two halves
  localparam int QR_OP_W = 3;
  localparam logic [QR_OP_W-1:0] QR_OP_R = 3'd0;  // R entries of a column group
  localparam logic [QR_OP_W-1:0] QR_OP_U = 3'd1;  // column update
  localparam logic [QR_OP_W-1:0] QR_OP_N = 3'd2;  // column norms
  localparam logic [QR_OP_W-1:0] QR_OP_Q = 3'd3;  // q of the pivot column
  localparam logic [QR_OP_W-1:0] QR_OP_S = 3'd4;  // R' scaling

  // Fields of a QR job that the engine keeps while it runs
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [EPOCH_W-1:0] epoch;
    logic bank;
    logic [NR_W-1:0] nr;
    logic [NT_W-1:0] nt;
    mod_e mod;
    logic [LLR_SCALE_W-1:0] llr_scale;
    logic [CLAMP_W-1:0] clamp;
  } qr_run_t;

  // Helpers
  function automatic int unsigned bits_per_dim(mod_e mod);
    case (mod)
      MOD_QPSK:  bits_per_dim = 1;
      MOD_QAM16: bits_per_dim = 2;
      default:   bits_per_dim = 3;
    endcase
  endfunction

  function automatic int unsigned k_value(kmode_e k);
    case (k)
      K_4: k_value = 4;
      K_8: k_value = 8;
      default: k_value = 16;
    endcase
  endfunction

  // Level stage parts
  // jmd_lvl_cancel, jmd_lvl_enumerate and jmd_lvl_metric pass each parent's
  // children, magnitude codes and products b^2 and b rd in these widths.
  localparam int LVL_PAM_MAX = 1 << (BITS_MAX / 2);
  localparam int LVL_CHILDREN = (K_MAX < LVL_PAM_MAX) ? K_MAX : LVL_PAM_MAX;
  localparam int LVL_MAGS = LVL_PAM_MAX / 2;
  localparam int LVL_MAG_W = $clog2(LVL_MAGS);
  localparam int LVL_SQUARE_W = 2 * B_W - 2;
  localparam int LVL_PRODUCT_W = B_W + R_W;

  // Magnitude code (|s| - 1) / 2 of an odd symbol
  function automatic logic [LVL_MAG_W-1:0] sym_mag(input logic [SYM_W-1:0] sym);
    sym_mag = sym[SYM_W-1] ? ~sym[LVL_MAG_W:1] : sym[LVL_MAG_W:1];
  endfunction

endpackage
