// Shared widths, records and codes of Doune-SD
package dsd_pkg;

  // Block geometry
  localparam int MAX_LAYERS = 4;
  localparam int MAX_RX = 8;
  localparam int RX_PER_BEAT = 4;
  localparam int NUM_CONTEXTS = 4;
  localparam int NUM_SLOTS = 2;
  localparam int SLOT_W = 1;
  localparam int GROUP_RES = 4;
  localparam int GROUPS_PER_PRB = 3;
  localparam int MATRICES_PER_PRB = 3;
  localparam int MAX_PRBS = 273;
  localparam int SYMBOLS_PER_SLOT = 14;
  localparam int NUM_RBAR = 6;

  // Reorder buffer tags
  localparam int ROB_DEPTH = 128;
  localparam int TAG_W = 7;

  // Bus widths
  localparam int AXIS_W = 128;
  localparam int AXIS_BYTES = AXIS_W / 8;
  localparam int CHAN_TUSER_W = 2;
  localparam int RX_TUSER_W = 18;
  localparam int AXI_ADDR_W = 32;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;
  localparam int DESC_BYTES = 64;
  localparam int DESC_W = DESC_BYTES * 8;
  localparam int DESC_BEATS = DESC_BYTES / (AXI_DATA_W / 8);
  localparam int STATUS_OFFSET = 48;

  // Sample and parameter formats
  localparam int IQ_W = 16;
  localparam int SIGMA2_W = 32;
  localparam int SEQ_W = 16;
  localparam int SEQ_WINDOW = 8;
  localparam int DRAIN_W = 20;

  // Receive antennas per job: descriptor code, the sender's bit on each
  // stream's start beat, and beat counts wide enough for a 14-symbol,
  // 273-PRB job at eight antennas (95,550 channel beats)
  localparam int NR_CODE_W = 2;
  localparam logic [NR_CODE_W-1:0] NR_CODE_4 = 2'd0;
  localparam logic [NR_CODE_W-1:0] NR_CODE_8 = 2'd1;
  localparam int RX_TUSER_NR_BIT = 17;
  localparam int CHAN_HEADER_NR_BIT = 33;
  localparam int BEAT_COUNT_W = 17;
  localparam int COORD_W = 16;
  localparam int COORD_FRAC = 10;
  localparam int RBAR_W = 16;
  localparam int RBAR_FRAC = 10;
  localparam int WEIGHT_W = 16;
  localparam int WEIGHT_FRAC = 7;
  localparam int FACTOR_W = 16;
  localparam int FACTOR_FRAC = 11;
  localparam logic [FACTOR_W-1:0] FACTOR_MAX = '1;
  localparam int ENERGY_W = 7;
  localparam int FILT_W = 16;
  localparam int FILT_EXP_W = 6;
  localparam int METRIC_W = 24;
  localparam int METRIC_FRAC = 6;
  localparam logic [METRIC_W-1:0] METRIC_MAX = '1;
  localparam int DELTA_W = 16;
  localparam int LMAX_W = 16;
  localparam int LLR_SCALE_W = 8;
  localparam int LLR_SCALE_FRAC = 4;
  localparam int LLR_W = 8;
  localparam int LLR_MAG_MAX = 127;
  localparam int BITS_MAX = 8;
  localparam int LLRS_MAX = MAX_LAYERS * BITS_MAX;
  localparam int AXIS_LLRS = AXIS_W / LLR_W;
  localparam int ILL_COND_W = 16;
  localparam int TIMEOUT_W = 24;

  // Search budgets
  localparam int T1_W = 8;
  localparam int B_W = 4;
  localparam int B_MAX = 8;
  localparam int T2_W = 7;
  localparam int CAP_W = 9;
  localparam int AXIS_CAND_MAX = 4;
  localparam int VOTE_N_W = 7;
  localparam int VOTE_N_MAX = 64;
  localparam int VBIAS_W = 8;
  localparam int GROUP_PRBS_W = 9;

  // Interference mode
  localparam int NI_MAX = 2;
  localparam int CAND_W = 4;
  localparam int NUM_CLS_GROUPS = 16;
  localparam int CLS_GROUP_W = 4;
  localparam int VOTE_W = 7;
  localparam int AXIS_INDEX_W = 4;
  localparam int RERUN_DEPTH = 4;

  // Position of an RE in its job
  localparam int SYM_W = 4;
  localparam int PRB_W = 9;
  localparam int SUB_W = 2;

  typedef enum logic [1:0] {
    MOD_QPSK   = 2'd0,
    MOD_16QAM  = 2'd1,
    MOD_64QAM  = 2'd2,
    MOD_256QAM = 2'd3
  } mod_e;

  typedef enum logic [3:0] {
    STATUS_OK            = 4'd0,
    STATUS_FIELD_ERROR   = 4'd1,
    STATUS_BUS_ERROR     = 4'd2,
    STATUS_LENGTH_ERROR  = 4'd3,
    STATUS_FRAMING_ERROR = 4'd4,
    STATUS_INPUT_TIMEOUT = 4'd5,
    STATUS_ABORTED       = 4'd6,
    STATUS_NR_MISMATCH   = 4'd7
  } status_e;

  // Reasons an RE leaves as an erasure, one bit each
  localparam int ERASE_W = 6;
  localparam int ERASE_SIGMA0 = 0;
  localparam int ERASE_SATURATED = 1;
  localparam int ERASE_MISSING = 2;
  localparam int ERASE_FRAMING = 3;
  localparam int ERASE_ILL_COND = 4;
  localparam int ERASE_NUMERIC = 5;

  typedef struct packed {
    logic signed [IQ_W-1:0] im;
    logic signed [IQ_W-1:0] re;
  } cplx16_t;

  typedef struct packed {
    logic gen;
    logic [TAG_W-1:0] index;
  } tag_t;

  // How an RE is searched: decided covers plain jobs, later REs and re-runs
  typedef enum logic [1:0] {
    RUN_DECIDED  = 2'd0,
    RUN_EXTENDED = 2'd1,
    RUN_RESUME   = 2'd2
  } run_e;

  // Axis indices of one level's point
  typedef struct packed {
    logic [AXIS_INDEX_W-1:0] im;
    logic [AXIS_INDEX_W-1:0] re;
  } axis_pair_t;

  // One interferer's vote of a window RE
  typedef struct packed {
    logic valid;
    mod_e modulation;
  } vote_t;

  // Register offsets (bytes)
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_BASE = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_SIZE = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_HEAD = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_TAIL = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_ILL_COND = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_INPUT_TIMEOUT = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_COUNTER_CTRL = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_COUNTER_BASE = 12'h100;
  localparam logic [AXIL_DATA_W-1:0] DSD_ID_VALUE = 32'h4453_4401;
  localparam int RING_IDX_W = 16;

  localparam int IRQ_JOB_DONE = 0;
  localparam int IRQ_JOB_ERROR = 1;
  localparam int IRQ_BUS_ERROR = 2;
  localparam int IRQ_ABORT_DONE = 3;
  localparam int IRQ_W = 4;

  localparam logic [ILL_COND_W-1:0] ILL_COND_RESET = 16'h0010;
  localparam logic [TIMEOUT_W-1:0] INPUT_TIMEOUT_RESET = 24'h01_0000;

  // Iterative detection: a-priori stream, descriptor fields and records
  localparam int APRI_TUSER_W = 17;
  localparam int APRI_MAG_W = 7;
  localparam int APRI_SCALE_W = 8;
  localparam int APRI_SCALE_FRAC = 6;
  localparam int APRI_METRIC_W = APRI_MAG_W + APRI_SCALE_W;
  localparam int APRI_DELTA_W = 17;
  localparam int RESULT_DELTA_W = APRI_DELTA_W + 1;
  localparam int APRI_FIFO_DEPTH = 512;
  localparam int APRI_UNPACK_BEATS = 3;
  localparam int APRI_HELD_BEATS = APRI_FIFO_DEPTH + APRI_UNPACK_BEATS + 1;
  localparam int APRI_ROTATE_DEPTH = 8;

  // Bit positions in the fetched descriptor: APRI is word 0 [16], APRI_SCALE word 5 [23:16]
  localparam int DESC_APRI_BIT = 16;
  localparam int DESC_APRI_SCALE_LSB = 5 * 32 + 16;

  // One a-priori LLR as taken from the stream, -128 already clamped; sign 1 favours bit 1
  typedef struct packed {
    logic sign;
    logic [APRI_MAG_W-1:0] magnitude;
  } apri_byte_t;

  // An RE's a-priori LLRs, in original layer order up to the rotation and in level order after it
  typedef apri_byte_t [MAX_LAYERS-1:0][BITS_MAX-1:0] apri_t;

  // Input buffer to rotation, one RE of an iterative job
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic missing;
    apri_t llr;
  } apri_rec_t;

  // One a-priori LLR in metric units, |byte| * APRI_SCALE
  typedef struct packed {
    logic sign;
    logic [APRI_METRIC_W-1:0] magnitude;
  } apri_metric_t;

  // Dispatcher to engine and engine to LLR unit, in level order
  typedef apri_metric_t [MAX_LAYERS-1:0][BITS_MAX-1:0] apri_scaled_t;

  // Per job slot, beside job_cfg_t
  typedef struct packed {
    logic iterative;
    logic [APRI_SCALE_W-1:0] scale;
  } apri_cfg_t;

  // Descriptor as fetched, bytes 0 to 47 (bytes 48 to 63 hold the status)
  typedef struct packed {
    logic [127:0] status_area;
    logic [191:0] reserved;
    logic [22:0] reserved5;
    logic [GROUP_PRBS_W-1:0] group_prbs;
    logic [VBIAS_W-1:0] vbias;
    logic [VOTE_N_W:0] vote_n;
    logic [LMAX_W-1:0] lmax;
    logic [LLR_SCALE_W-1:0] llr_scale;
    logic [MAX_LAYERS-1:0][B_W-1:0] b;
    logic [T1_W-1:0] t1;
    logic [5:0] reserved2;
    logic [PRB_W-1:0] prb_count;
    logic [PRB_W-1:0] prb_first;
    logic [SYM_W-1:0] sym_count;
    logic [SYM_W-1:0] sym_first;
    logic [1:0][3:0] cand;
    mod_e [MAX_LAYERS-1:0] mod;
    logic [2:0] reserved1b;
    logic order_modified;
    logic [NR_CODE_W-1:0] nr;
    logic [1:0] ni;
    logic [0:0] reserved1;
    logic [2:0] ns;
    logic [0:0] reserved0b;
    logic [2:0] nt;
    logic [15:0] reserved0;
    logic [SEQ_W-1:0] seq;
  } desc_t;

  // Decoded job parameters, one per job slot
  typedef struct packed {
    logic reject;
    logic [SEQ_W-1:0] seq;
    logic [2:0] nt;
    logic [2:0] ns;
    logic [1:0] ni;
    logic order_modified;
    logic nr8;
    mod_e [MAX_LAYERS-1:0] mod;
    logic [1:0][3:0] cand;
    logic [SYM_W-1:0] sym_first;
    logic [SYM_W-1:0] sym_count;
    logic [PRB_W-1:0] prb_first;
    logic [PRB_W-1:0] prb_count;
    logic [T1_W-1:0] t1;
    logic [MAX_LAYERS-1:0][B_W-1:0] b;
    logic [T2_W-1:0] t2;
    logic [CAP_W-1:0] cap;
    logic [LMAX_W-1:0] lmax;
    logic [LLR_SCALE_W-1:0] llr_scale;
    logic [VOTE_N_W-1:0] vote_n;
    logic [VBIAS_W-1:0] vbias;
    logic [GROUP_PRBS_W-1:0] group_prbs;
  } job_cfg_t;

  // Status record written to descriptor bytes 48 to 63
  typedef struct packed {
    logic [31:0] reserved;
    logic [31:0] erased_res;
    logic [31:0] output_res;
    logic [SEQ_W-1:0] seq;
    logic [6:0] reserved_flags;
    logic done;
    logic [3:0] reserved_code;
    status_e code;
  } job_status_t;

  // Input buffer to QR unit, one channel group; rows 4 to 7 are zero at NR = 4
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic last;
    logic nr8;
    logic [SYM_W-1:0] symbol;
    logic [PRB_W-1:0] prb;
    logic [SUB_W-1:0] sub;
    logic [ERASE_W-1:0] erase;
    logic [SIGMA2_W-1:0] sigma2;
    cplx16_t [MAX_RX-1:0][MAX_LAYERS-1:0] h;
  } group_t;

  // Input buffer to rotation, one whole RE of received samples; antennas 4
  // to 7 are zero at NR = 4
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic nr8;
    cplx16_t [MAX_RX-1:0] y;
  } rx_t;

  // QR unit to rotation, one channel group; level 0 is the leaf, and filter
  // columns 4 to 7 are zero at NR = 4
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic last;
    logic nr8;
    logic [SYM_W-1:0] symbol;
    logic [PRB_W-1:0] prb;
    logic [SUB_W-1:0] sub;
    logic [ERASE_W-1:0] erase;
    logic [MAX_LAYERS-1:0][1:0] perm;
    cplx16_t [MAX_LAYERS-1:0][MAX_RX-1:0] filt;
    logic [MAX_LAYERS-1:0][FILT_EXP_W-1:0] filt_exp;
    cplx16_t [NUM_RBAR-1:0] rbar;
    logic [MAX_LAYERS-1:0][WEIGHT_W-1:0] weight;
    logic [MAX_LAYERS-1:0][FACTOR_W-1:0] factor;
    logic [MAX_LAYERS-1:0] drop;
  } qr_out_t;

  // Metadata written into the reorder buffer when a tag is allocated
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic last;
    logic [2:0] nt;
    logic [2:0] ns;
    logic [MAX_LAYERS-1:0][1:0] perm;
    mod_e [MAX_LAYERS-1:0] layer_mod;
  } rob_meta_t;

  // Rotation to dispatcher, one RE for the RE store
  typedef struct packed {
    tag_t tag;
    logic [SLOT_W-1:0] slot;
    logic [ERASE_W-1:0] erase;
    logic [2:0] nt;
    mod_e [MAX_LAYERS-1:0] level_mod;
    cplx16_t [MAX_LAYERS-1:0] ybar;
    cplx16_t [NUM_RBAR-1:0] rbar;
    logic [MAX_LAYERS-1:0][WEIGHT_W-1:0] weight;
    logic [MAX_LAYERS-1:0][FACTOR_W-1:0] factor;
    logic [MAX_LAYERS-1:0] drop;
    logic [2:0] ns;
    logic [MAX_LAYERS-1:0] level_interferer;
    logic [MAX_LAYERS-1:0] level_index;
    logic [CLS_GROUP_W-1:0] cls_group;
    logic cls_window;
    logic cls_open;
    logic [VOTE_N_W-1:0] cls_size;
    apri_t apri;
  } re_t;

  // Dispatcher to engine, one RE with its budget
  typedef struct packed {
    tag_t tag;
    logic [SLOT_W-1:0] slot;
    logic [2:0] nt;
    mod_e [MAX_LAYERS-1:0] level_mod;
    cplx16_t [MAX_LAYERS-1:0] ybar;
    cplx16_t [NUM_RBAR-1:0] rbar;
    logic [MAX_LAYERS-1:0][WEIGHT_W-1:0] weight;
    logic [MAX_LAYERS-1:0][FACTOR_W-1:0] factor;
    logic [T1_W-1:0] t1;
    logic [MAX_LAYERS-1:0][B_W-1:0] b;
    logic [CAP_W-1:0] cap;
    logic [LMAX_W-1:0] lmax;
    run_e run;
    logic [MAX_LAYERS-1:0][CAND_W-1:0] alphabet;
    logic [MAX_LAYERS-1:0] drop;
    logic [2:0] ns;
    logic [T1_W-1:0] s1_limit;
    logic [CAP_W-1:0] visits_start;
    axis_pair_t [MAX_LAYERS-1:0] path;
    logic resume_s1_cap_hit;
    logic [CLS_GROUP_W-1:0] cls_group;
    logic [MAX_LAYERS-1:0] level_interferer;
    logic [MAX_LAYERS-1:0] level_index;
    logic iterative;
    apri_scaled_t apri;
  } task_t;

  // Engine to LLR unit; label holds the stage-1 bits. A plain RE's delta is
  // clipped to Lmax, an iterative RE's is L_D towards the stage-1 bit, signed.
  // best_label holds the bits of the lowest-metric path of both stages.
  typedef struct packed {
    tag_t tag;
    logic [SLOT_W-1:0] slot;
    logic [2:0] nt;
    mod_e [MAX_LAYERS-1:0] level_mod;
    logic [MAX_LAYERS-1:0][BITS_MAX-1:0] label;
    logic [MAX_LAYERS-1:0][BITS_MAX-1:0][RESULT_DELTA_W-1:0] delta;
    logic [CAP_W-1:0] visits;
    logic s1_cap_hit;
    logic s2_cap_hit;
    logic counter_beat_ml;
    logic [CAP_W-1:0] prunes;
    logic [2:0] ns;
    logic iterative;
    apri_scaled_t apri;
    logic [MAX_LAYERS-1:0][BITS_MAX-1:0] missing;
    logic [MAX_LAYERS-1:0][BITS_MAX-1:0] best_label;
  } result_t;

  // Dispatcher to LLR unit for an RE that bypasses the engines
  typedef struct packed {
    tag_t tag;
    logic [SLOT_W-1:0] slot;
    logic [ERASE_W-1:0] erase;
  } erasure_t;

  // LLR unit to reorder buffer; lanes are in level order
  typedef struct packed {
    tag_t tag;
    logic erase;
    logic [MAX_LAYERS-1:0][BITS_MAX-1:0][LLR_W-1:0] llr;
  } llr_out_t;

  // Reorder buffer to packer; lanes are in original layer order
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic last;
    logic close;
    logic erase;
    logic [2:0] nt;
    logic [2:0] ns;
    mod_e [MAX_LAYERS-1:0] layer_mod;
    logic [MAX_LAYERS-1:0][BITS_MAX-1:0][LLR_W-1:0] llr;
  } release_t;

  // Packer to job processor when a job's packet has closed
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [31:0] output_res;
    logic [31:0] erased_res;
    logic aborted;
  } out_done_t;

  // Input buffer to job processor when a job's input has ended
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    status_e code;
  } in_done_t;

  // Framing state of an input stream's intake
  typedef enum logic [2:0] {
    INTAKE_IDLE,
    INTAKE_WAIT,
    INTAKE_BODY,
    INTAKE_STALE,
    INTAKE_EXTRA,
    INTAKE_DROP,
    INTAKE_DONE
  } intake_state_e;

  // Engine to classifier when an extended run ends
  typedef struct packed {
    tag_t tag;
    logic [SLOT_W-1:0] slot;
    logic [CLS_GROUP_W-1:0] cls_group;
    axis_pair_t [MAX_LAYERS-1:0] path;
    vote_t [NI_MAX-1:0] vote;
    logic [CAP_W-1:0] visits;
    logic s1_cap_hit;
  } park_t;

  // Park table entry, by tag index
  typedef struct packed {
    axis_pair_t [MAX_LAYERS-1:0] path;
    vote_t [NI_MAX-1:0] vote;
    logic [CAP_W-1:0] visits;
    logic s1_cap_hit;
  } park_entry_t;

  // Dispatcher to classifier, for a group's first RE and for abstaining window REs
  typedef struct packed {
    logic [CLS_GROUP_W-1:0] cls_group;
    logic [SLOT_W-1:0] slot;
    logic open;
    logic [TAG_W-1:0] first_tag;
    logic [VOTE_N_W-1:0] size;
    logic abstain;
  } cls_intake_t;

  // Classifier to dispatcher, broadcast once per group
  typedef struct packed {
    logic [CLS_GROUP_W-1:0] cls_group;
    mod_e [NI_MAX-1:0] decision;
  } cls_decision_t;

  // Classifier re-run queue to dispatcher
  typedef struct packed {
    tag_t tag;
    logic [SLOT_W-1:0] slot;
    logic [CLS_GROUP_W-1:0] cls_group;
    logic resume;
    axis_pair_t [MAX_LAYERS-1:0] path;
    logic [CAP_W-1:0] visits;
    logic s1_cap_hit;
  } rerun_t;

  // Index of rbar for row k and column j, k < j, levels counted from the leaf
  function automatic int rbar_index(input logic [1:0] k, input logic [1:0] j);
    case ({k, j})
      4'b00_01: return 0;
      4'b00_10: return 1;
      4'b00_11: return 2;
      4'b01_10: return 3;
      4'b01_11: return 4;
      default: return 5;
    endcase
  endfunction

  function automatic logic [3:0] mod_bits(input mod_e mod);
    return 4'(2 * (int'(mod) + 1));
  endfunction

  function automatic logic [4:0] mod_side(input mod_e mod);
    return 5'(2 << int'(mod));
  endfunction

  // Health counters: words of the counter window, and the statistics of an
  // engine result that the LLR unit takes
  localparam int HEALTH_WORDS = 32;

  typedef struct packed {
    logic s1_cap_hit;
    logic s2_cap_hit;
    logic counter_beat_ml;
    logic [CAP_W-1:0] prunes;
    logic [CAP_W-1:0] visits;
  } result_stats_t;

  // Counter words of iterative jobs and the counter window that holds them
  localparam int HEALTH_ITERATIVE_RES = 31;
  localparam int HEALTH_APRI_DROPPED_PACKETS = 32;
  localparam int HEALTH_APRI_CLAMPED_BYTES = 33;
  localparam int HEALTH_WORDS_ITERATIVE = 64;

  // Jobs ended with STATUS_NR_MISMATCH, past the words of JOBS_BY_CODE
  localparam int HEALTH_NR_MISMATCH_JOBS = 34;

endpackage
