// Lumut-SCL shared parameters, types and payloads
package lmt_pkg;

  // list and datapath sizes
  localparam int L_MAX = 8;
  localparam int SLOT_W = 3;
  localparam int LIST_LOG_W = 2;
  localparam int PE_NUM = 64;
  localparam int PE_GROUPS = 8;
  localparam int PE_PER_GROUP = 8;
  localparam int LANES = 8;
  localparam int WIDE_LANES = 16;
  localparam int CH_ROW_LLRS = 64;
  localparam int LEAF_MAX = 32;
  localparam int LEAF_LOG_W = 4;
  localparam int LEAF_POS_W = 5;
  localparam int LEAF_SUM_W = 12;
  localparam int MAG_W = 7;
  localparam int MINS = 3;

  // code sizes, always wide enough for N = 1024
  localparam int N_LIMIT = 1024;
  localparam int N_LOG_W = 4;
  localparam int POS_W = 10;
  localparam int CNT_W = 11;
  localparam int K_W = 10;
  localparam int E_W = 14;
  localparam int E_LIMIT = 8192;

  // number formats
  localparam int LLR_CH_W = 6;
  localparam int LLR_W = 8;
  localparam int PM_W = 10;
  localparam logic signed [LLR_CH_W-1:0] LLR_CH_MAX = 6'sd31;
  localparam logic signed [LLR_W-1:0] LLR_MAX = 8'sd127;
  localparam logic [PM_W-1:0] PM_MAX = 10'd1023;

  // LLR buffer
  localparam int BUF_BANKS = 8;
  localparam int BUF_ADDR_W = 13;
  localparam int BUF_BANK_ADDR_W = 11;
  localparam int BUF_DEPTH_DL = 1024;
  localparam int BUF_DEPTH_UL = 1152;

  // CRC
  localparam int CRC_MAX = 24;
  localparam int CRC_IDX_W = 5;
  localparam int RNTI_W = 16;

  // interleaved CRC codeword of the downlink, payload and CRC bits
  localparam int K_MAX_DL = 164;
  localparam int PAY_IDX_W = 8;

  // job identity
  localparam int TAG_W = 8;
  localparam int CAND_W = 6;
  localparam int CAND_MAX = 64;
  localparam int JOB_ID_W = 4;
  localparam int CYC_W = 16;

  // bit-flip retry
  localparam int FLIPS_MAX = 8;
  localparam int FLIPS_W = 4;
  localparam int FLIP_ENTRIES = 8;
  localparam int STEP_W = 11;

  // result payload
  localparam int RES_DATA_W = 64;
  localparam int A_MAX_DL = 140;
  localparam int A_MAX_UL = 1012;

  typedef enum logic [1:0] {
    CRC_6  = 2'd0,
    CRC_11 = 2'd1,
    CRC_24 = 2'd2
  } lmt_crc_e;

  typedef enum logic [1:0] {
    RM_REPEAT   = 2'd0,
    RM_PUNCTURE = 2'd1,
    RM_SHORTEN  = 2'd2
  } lmt_rm_e;

  typedef enum logic [2:0] {
    LEAF_R0  = 3'd0,
    LEAF_BIT = 3'd1,
    LEAF_REP = 3'd2,
    LEAF_SPC = 3'd3,
    LEAF_R1  = 3'd4
  } lmt_leaf_cls_e;

  typedef enum logic [1:0] {
    RES_CRC_OK     = 2'd0,
    RES_CRC_FAIL   = 2'd1,
    RES_EARLY_TERM = 2'd2
  } lmt_res_status_e;

  // job token from a front end to the core
  typedef struct packed {
    logic [JOB_ID_W-1:0] id;
    logic [TAG_W-1:0] tag;
    logic [CAND_W-1:0] cand;
    logic [K_W-1:0] k;
    logic [E_W-1:0] e;
    logic [BUF_ADDR_W-1:0] llr_base;
    lmt_crc_e crc;
    logic crc_ilv;
    logic [RNTI_W-1:0] rnti;
    logic [LIST_LOG_W-1:0] list_log2;
    logic early_stop;
    logic [PM_W-1:0] pm_gap_min;
    logic bit_ilv;
    logic share_llr;
    logic [FLIPS_W-1:0] flips;
  } lmt_job_t;

  // code parameters, built by code construction
  typedef struct packed {
    logic [N_LOG_W-1:0] n_log2;
    lmt_rm_e mode;
    logic [CNT_W-1:0] fill;
    logic [CRC_MAX-1:0] crc_init;
    logic [CRC_MAX-1:0] crc_mask;
    logic [K_W-1:0] a_len;
  } lmt_code_t;

  // job in preparation and decode, with its buffer halves
  typedef struct packed {
    lmt_job_t job;
    lmt_code_t code;
    logic tbl_half;
    logic ch_half;
    logic msg_half;
  } lmt_prep_t;

  // leaf schedule entry
  typedef struct packed {
    lmt_leaf_cls_e cls;
    logic [LEAF_LOG_W-1:0] size_log2;
    logic [POS_W-1:0] first_bit;
    logic last;
  } lmt_leaf_t;

  // syndrome column of one information bit in decoding order
  typedef struct packed {
    logic [CRC_MAX-1:0] column;
    logic check;
    logic [CRC_IDX_W-1:0] check_bit;
  } lmt_crc_col_t;

  // one child of a fork step, ordered by (valid, pm, kind, parent)
  typedef struct packed {
    logic valid;
    logic [PM_W-1:0] pm;
    logic alt;
    logic [SLOT_W-1:0] parent;
  } lmt_child_t;

  localparam int CHILD_KEY_W = 1 + PM_W + 1 + SLOT_W;

  // Total key of a child, smaller first. Invalid children all share the
  // largest key, so sorters and merges treat them as equal.
  function automatic logic [CHILD_KEY_W-1:0] child_key(input lmt_child_t child);
    return child.valid ? {1'b0, child.pm, child.alt, child.parent} : {1'b1, (CHILD_KEY_W - 1)'(0)};
  endfunction

  // leaf LLRs of one path reduced in the step that produces them
  typedef struct packed {
    logic [LEAF_MAX-1:0] hard;
    logic [LEAF_SUM_W-1:0] sum_neg;
    logic [LEAF_SUM_W-1:0] sum_pos;
    logic [MINS-1:0][MAG_W-1:0] mag;
    logic [MINS-1:0][LEAF_POS_W-1:0] pos;
  } lmt_leaf_red_t;

  // children of one path in one step of a leaf, words in the code domain
  typedef struct packed {
    logic forks;
    logic last;
    logic [LEAF_MAX-1:0] kept_word;
    logic [LEAF_MAX-1:0] alt_word;
    logic [LEAF_SUM_W-1:0] kept_add;
    logic [LEAF_SUM_W-1:0] alt_add;
  } lmt_leaf_step_t;

  // decisions of one leaf or fork step, per slot after the step
  typedef struct packed {
    logic [L_MAX-1:0] slot_valid;
    logic [L_MAX-1:0][SLOT_W-1:0] src_slot;
    logic [L_MAX-1:0][LEAF_MAX-1:0] bits;
    logic [LEAF_MAX-1:0] info_mask;
    logic [K_W-1:0] first_info;
    logic [POS_W-1:0] first_bit;
    logic last;
  } lmt_dec_t;

  // CRC-aided final choice of one job
  typedef struct packed {
    lmt_res_status_e   status;
    logic [SLOT_W-1:0] winner;
    logic [PM_W-1:0]   pm_gap;
    logic [CYC_W-1:0]  cycles;
    logic [FLIPS_W-1:0] attempt;
  } lmt_final_t;

  // slot log entry, one per forking leaf
  typedef struct packed {
    logic [POS_W-1:0] first_bit;
    logic [L_MAX-1:0][SLOT_W-1:0] parent;
  } lmt_slot_log_t;

  // compacted frozen-map word in the result writer, ranks base up to top - 1
  typedef struct packed {
    logic last;
    logic [63:0] bits;
    logic [K_W-1:0] base;
    logic [K_W-1:0] top;
  } lmt_rw_ranks_t;

  // result header, constant over the beats of one record
  typedef struct packed {
    logic [JOB_ID_W-1:0] id;
    logic [TAG_W-1:0] tag;
    logic [CAND_W-1:0] cand;
    logic [K_W-1:0] k;
    logic [K_W-1:0] a_len;
    lmt_res_status_e status;
    logic [PM_W-1:0] pm_gap;
    logic [CYC_W-1:0] cycles;
    logic [FLIPS_W-1:0] attempt;
  } lmt_res_hdr_t;

  // saturating helpers shared by rate recovery and the PE array
  function automatic logic signed [LLR_W-1:0] sat_llr(input logic signed [LLR_W:0] value);
    if (value > $signed({1'b0, LLR_MAX})) begin
      return LLR_MAX;
    end else if (value < -$signed({1'b0, LLR_MAX})) begin
      return -LLR_MAX;
    end
    return value[LLR_W-1:0];
  endfunction

  function automatic logic [PM_W-1:0] sat_pm(input logic [PM_W:0] value);
    return value[PM_W] ? PM_MAX : value[PM_W-1:0];
  endfunction

  // PM plus a leaf amount, saturated once
  function automatic logic [PM_W-1:0] add_pm(input logic [PM_W-1:0] pm,
                                             input logic [LEAF_SUM_W-1:0] amount);
    logic [LEAF_SUM_W:0] sum;
    sum = (LEAF_SUM_W + 1)'(pm) + (LEAF_SUM_W + 1)'(amount);
    return (sum > (LEAF_SUM_W + 1)'(PM_MAX)) ? PM_MAX : sum[PM_W-1:0];
  endfunction

  // polar transform of a leaf word, zero-padded above the leaf size; it is its
  // own inverse, so it maps code bits to message bits and back
  function automatic logic [LEAF_MAX-1:0] leaf_polar(input logic [LEAF_MAX-1:0] bits);
    logic [LEAF_MAX-1:0] word;
    word = bits;
    for (int level = 0; level < LEAF_POS_W; level++) begin
      for (int i = 0; i < LEAF_MAX; i++) begin
        if (((i >> level) & 1) == 0) begin
          word[i] = word[i] ^ word[i+(1<<level)];
        end
      end
    end
    return word;
  endfunction

  // operand source and result target of a path LLR memory step
  typedef enum logic [1:0] {
    SRC_NONE = 2'd0,
    SRC_CHANNEL = 2'd1,
    SRC_RAM = 2'd2,
    SRC_REG = 2'd3
  } lmt_llr_src_e;

endpackage
