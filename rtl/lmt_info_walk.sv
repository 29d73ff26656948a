// Information set walk
//
// We read the reliability ROM section of the job's N from the most reliable
// end, eight positions a cycle, and mark a position as information unless it
// is forced frozen by puncturing or shortening. A prefix count over the eight
// lanes stops the walk at exactly K positions. The information bitmap stays
// valid until the next start and is read by the scan.
module lmt_info_walk
  import lmt_pkg::*;
  import lmt_tables_pkg::*;
#(
  parameter int N_MAX = 1024
) (
  input logic clk,
  input logic rst_n,

  input logic ctor_walk_start,
  input logic [N_LOG_W-1:0] ctor_walk_n_log2,
  input lmt_rm_e ctor_walk_mode,
  input logic [CNT_W-1:0] ctor_walk_fill,
  input logic [CNT_W-1:0] ctor_walk_prefix,
  input logic [K_W-1:0] ctor_walk_k,
  output logic walk_ctor_done,

  output logic [N_MAX-1:0] walk_scan_info
);

  localparam int REL_WORDS = (2 * N_MAX - 32) / REL_LANES;
  localparam int WORD_ADDR_W = $clog2(REL_WORDS);
  localparam int WORD_CNT_W = WORD_ADDR_W + 1;
  localparam int LANE_CNT_W = 4;
  localparam int SUB_SHIFT_W = 3;
  localparam int SUB_W = $clog2(SUBBLOCKS);
  localparam int INFO_IDX_W = $clog2(N_MAX);

  logic active_q;
  logic [WORD_CNT_W-1:0] issued_q;
  logic [WORD_CNT_W-1:0] words_q;
  logic [WORD_ADDR_W-1:0] base_q;
  logic [N_LOG_W-1:0] n_log2_q;
  lmt_rm_e mode_q;
  logic [CNT_W-1:0] fill_q;
  logic [CNT_W-1:0] prefix_q;
  logic [K_W-1:0] k_q;
  logic [CNT_W-1:0] taken_q;

  logic rom_rd_en;
  logic [WORD_ADDR_W-1:0] rom_rd_addr;
  logic [REL_WORD_W-1:0] rom_rd_data;
  logic valid_s1_q;
  logic valid_s2_q;
  logic [REL_LANES-1:0][POS_W-1:0] pos_s2_q;
  logic [REL_LANES-1:0] elig_s2_q;

  logic [REL_LANES-1:0][POS_W-1:0] pos_s1;
  logic [REL_LANES-1:0] elig_s1;
  logic [REL_LANES-1:0] take_s2;
  logic [LANE_CNT_W-1:0] take_cnt_s2;
  logic [CNT_W-1:0] taken_next;
  logic walk_full;
  logic walk_drained;
  logic walk_end;

  // reliability ROM, the section of N at word N/8 - 4
  lmt_rom #(
    .DEPTH  (REL_WORDS),
    .WIDTH  (REL_WORD_W),
    .CONTENT(REL_ROM[REL_WORDS*REL_WORD_W-1:0])
  ) u_rel_rom (
    .clk(clk),
    .rd_en(rom_rd_en),
    .rd_addr(rom_rd_addr),
    .rd_data(rom_rd_data)
  );

  // job parameters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_log2_q <= '0;
      mode_q <= RM_REPEAT;
      fill_q <= '0;
      prefix_q <= '0;
      k_q <= '0;
      words_q <= '0;
      base_q <= '0;
    end else if (ctor_walk_start) begin
      n_log2_q <= ctor_walk_n_log2;
      mode_q <= ctor_walk_mode;
      fill_q <= ctor_walk_fill;
      prefix_q <= ctor_walk_prefix;
      k_q <= ctor_walk_k;
      words_q <= WORD_CNT_W'(1) << (ctor_walk_n_log2 - N_LOG_W'(3));
      base_q <= WORD_ADDR_W'((WORD_CNT_W'(1) << (ctor_walk_n_log2 - N_LOG_W'(3))) - WORD_CNT_W'(4));
    end
  end

  // word issue
  assign walk_full   = taken_q >= CNT_W'(k_q);
  assign rom_rd_en   = active_q && !walk_full && (issued_q != words_q);
  assign rom_rd_addr = base_q + WORD_ADDR_W'(issued_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else if (ctor_walk_start) begin
      issued_q <= '0;
    end else if (rom_rd_en) begin
      issued_q <= issued_q + WORD_CNT_W'(1);
    end
  end

  // stage 1: forced-frozen test per lane by the inverse sub-block pattern
  always_comb begin
    logic [SUB_SHIFT_W-1:0] shift;
    logic [SUB_W-1:0] block;
    logic [SUB_W-1:0] source;
    logic [POS_W-1:0] offset_mask;
    logic [CNT_W-1:0] index;
    shift = SUB_SHIFT_W'(n_log2_q - N_LOG_W'(5));
    offset_mask = (POS_W'(1) << shift) - POS_W'(1);
    for (int l = 0; l < REL_LANES; l++) begin
      pos_s1[l] = rom_rd_data[l*REL_ENTRY_W+:REL_ENTRY_W];
      block = SUB_W'(pos_s1[l] >> shift);
      source = SUBBLOCK_INVERSE[block*SUB_W+:SUB_W];
      index = (CNT_W'(source) << shift) | CNT_W'(pos_s1[l] & offset_mask);
      unique case (mode_q)
        RM_PUNCTURE: elig_s1[l] = (index >= fill_q) && (CNT_W'(pos_s1[l]) >= prefix_q);
        RM_SHORTEN: elig_s1[l] = index < fill_q;
        default: elig_s1[l] = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
    end else begin
      valid_s1_q <= rom_rd_en;
      valid_s2_q <= valid_s1_q && active_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      pos_s2_q  <= pos_s1;
      elig_s2_q <= elig_s1;
    end
  end

  // stage 2: take eligible lanes while fewer than K are taken
  always_comb begin
    logic [CNT_W-1:0] count;
    count = taken_q;
    take_cnt_s2 = '0;
    for (int l = 0; l < REL_LANES; l++) begin
      take_s2[l] = valid_s2_q && elig_s2_q[l] && (count < CNT_W'(k_q));
      count = count + CNT_W'(elig_s2_q[l]);
      take_cnt_s2 = take_cnt_s2 + LANE_CNT_W'(take_s2[l]);
    end
    taken_next = taken_q + CNT_W'(take_cnt_s2);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else if (ctor_walk_start) begin
      taken_q <= '0;
    end else if (valid_s2_q) begin
      taken_q <= taken_next;
    end
  end

  // information bitmap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_scan_info <= '0;
    end else if (ctor_walk_start) begin
      walk_scan_info <= '0;
    end else begin
      for (int l = 0; l < REL_LANES; l++) begin
        if (take_s2[l]) begin
          walk_scan_info[INFO_IDX_W'(pos_s2_q[l])] <= 1'b1;
        end
      end
    end
  end

  // end: K taken, or the section ran out with every word through the pipeline
  assign walk_drained = (issued_q == words_q) && !valid_s1_q && !valid_s2_q;
  assign walk_end = active_q && (walk_full || walk_drained);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (ctor_walk_start) begin
      active_q <= 1'b1;
    end else if (walk_end) begin
      active_q <= 1'b0;
    end
  end

  assign walk_ctor_done = walk_end;

endmodule
