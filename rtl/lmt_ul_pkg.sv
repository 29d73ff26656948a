// Uplink front-end types shared by the AXI4 manager units
package lmt_ul_pkg;

  localparam int IDX_W = 16;
  localparam int USER_TAG_W = 16;
  localparam int CODE_W = 8;
  localparam int WORD_ADDR_W = 29;
  localparam int BURST_MAX = 16;
  localparam int LLR_BURSTS_MAX = 4;
  localparam int CAUSE_W = 4;

  // status codes of the result record and status word
  localparam logic [CODE_W-1:0] ST_CRC_OK = 8'h00;
  localparam logic [CODE_W-1:0] ST_CRC_FAIL = 8'h01;
  localparam logic [CODE_W-1:0] ST_INVALID = 8'h10;
  localparam logic [CODE_W-1:0] ST_SEGMENTED = 8'h11;
  localparam logic [CODE_W-1:0] ST_LLR_ERROR = 8'h20;

  // halt causes
  localparam logic [CAUSE_W-1:0] CAUSE_NONE = 4'd0;
  localparam logic [CAUSE_W-1:0] CAUSE_DESC_READ = 4'd1;
  localparam logic [CAUSE_W-1:0] CAUSE_RESULT_WRITE = 4'd2;
  localparam logic [CAUSE_W-1:0] CAUSE_STATUS_WRITE = 4'd3;

  // AXI constants
  localparam logic [2:0] AXI_SIZE_8B = 3'd3;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  // what the writeback does with a job
  typedef enum logic [1:0] {
    WB_DECODED = 2'd0,
    WB_REJECTED = 2'd1,
    WB_DESC_ERROR = 2'd2,
    WB_LLR_ERROR = 2'd3
  } lmt_wb_kind_e;

  // one job in ring order, from the fetch side to the writeback
  typedef struct packed {
    lmt_wb_kind_e kind;
    logic [CODE_W-1:0] code;
    logic [IDX_W-1:0] ring_idx;
    logic [USER_TAG_W-1:0] user_tag;
    logic [lmt_pkg::K_W-1:0] a_len;
    logic [WORD_ADDR_W-1:0] res_addr;
    logic [WORD_ADDR_W-1:0] status_addr;
  } lmt_wb_entry_t;

endpackage
