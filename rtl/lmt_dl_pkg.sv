// Downlink front-end types: search descriptor, candidate and result record
package lmt_dl_pkg;

  import lmt_pkg::*;

  // queues
  localparam int JOBQ_DEPTH = 2;
  localparam int JOBQ_CNT_W = 2;
  localparam int RESQ_DEPTH = 16;
  localparam int RESQ_CNT_W = 5;
  localparam int REC_WORDS = 8;
  localparam int REC_WORD_W = 3;

  // decoder cores
  localparam int CORES_MAX = 2;

  // descriptor fields
  localparam int COUNT_W = 7;
  localparam int CRC_LEN_W = 5;
  localparam int CRC_LEN_DL = 24;
  localparam int K_MIN_DL = 36;

  // stream and timing
  localparam int PKT_BEATS_MAX = 1024;
  localparam int BEAT_CNT_W = 11;
  localparam int LOADED_W = 14;
  localparam int TIMEOUT_W = 16;
  localparam int TIMEOUT_CNT_W = 24;
  localparam int SEARCH_CYC_W = 32;

  // search header with the CFG in force at submit
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [RNTI_W-1:0] rnti;
    logic [K_W-1:0] k;
    logic [CRC_LEN_W-1:0] crc_len;
    logic [COUNT_W-1:0] count;
    logic [LIST_LOG_W-1:0] list_log2;
    logic early_stop;
    logic [PM_W-1:0] pm_gap_min;
    logic [FLIPS_W-1:0] flips;
  } lmt_search_t;

  typedef struct packed {
    logic [BUF_ADDR_W-1:0] offset;
    logic [E_W-1:0] e;
  } lmt_cand_t;

  typedef logic [REC_WORDS-1:0][31:0] lmt_record_t;

  // record word 0 fields
  localparam int REC_SUMMARY_BIT = 30;
  localparam int REC_DUP_BIT = 29;
  localparam int REC_UNCHECKED_BIT = 28;
  localparam int REC_DUP_CAND_LSB = 8;

  // duplicate table of a search
  localparam int DUP_ENTRIES = 8;

endpackage
