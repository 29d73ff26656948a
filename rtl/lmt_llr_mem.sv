// Channel memory and path LLR storage
//
// The channel memory (lmt_ch_mem) holds two halves of N_MAX channel LLRs in
// rows of 64 and is read by every path through a broadcast. Path LLRs of stages 32 and up sit in
// eight banks of single-port RAM, one macro for odd and one for even stages, and
// a word is a chunk of eight (α[k], α[k + M/2]) pairs. Chunk j of slot q's copy
// of a stage is in bank (q + j) mod 8. Stages 2 to 16 live in per-slot
// registers. Every slot has a copy-on-write pointer per stage naming the copy
// it reads, and a write always goes to the writer's own copy. The control
// (lmt_llr_ctrl) sits apart from the data, which lmt_llr_slice carries in
// slices of a few bits of every LLR.
module lmt_llr_mem
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024,
  parameter bit IHP_MACRO = 1'b0,
  parameter int CH_WR_LANES = LANES,
  localparam int CHUNK_W = POS_W - 4
) (
  input logic clk,
  input logic rst_n,

  // channel memory write from rate recovery
  input logic [CH_WR_LANES-1:0] rr_ch_wr_en,
  input logic rr_ch_wr_half,
  input logic rr_ch_wr_acc,
  input logic [CH_WR_LANES-1:0][POS_W-1:0] rr_ch_wr_addr,
  input logic signed [CH_WR_LANES-1:0][LLR_W-1:0] rr_ch_wr_llr,

  // job start
  input logic seq_dp_start,
  input lmt_prep_t seq_dp_prep,

  // step issue
  input logic seq_dp_step_valid_s0,
  input logic [N_LOG_W-1:0] seq_dp_step_stage_s0,
  input logic [PE_GROUPS-1:0] seq_dp_grp_valid_s0,
  input logic [PE_GROUPS-1:0][SLOT_W-1:0] seq_dp_grp_slot_s0,
  input logic [PE_GROUPS-1:0][CHUNK_W-1:0] seq_dp_grp_chunk_s0,

  // step execute
  input logic seq_dp_step_valid_s1,
  input logic seq_dp_step_leaf_s1,
  input logic [N_LOG_W-1:0] seq_dp_step_stage_s1,
  input logic [PE_GROUPS-1:0] seq_dp_grp_valid_s1,
  input logic [PE_GROUPS-1:0][SLOT_W-1:0] seq_dp_grp_slot_s1,
  input logic [PE_GROUPS-1:0][CHUNK_W-1:0] seq_dp_grp_chunk_s1,

  // PE operands and results
  output logic signed [PE_NUM-1:0][LLR_W-1:0] mem_pe_llr_a,
  output logic signed [PE_NUM-1:0][LLR_W-1:0] mem_pe_llr_b,
  input  logic signed [PE_NUM-1:0][LLR_W-1:0] pe_dp_llr,

  // leaf commit, pointer copy on a fork
  input logic pm_dp_commit_valid,
  input logic pm_dp_commit_fork,
  input lmt_dec_t pm_dp_commit
);

  localparam int N_MAX_LOG = $clog2(N_MAX);
  localparam int CH_ROWS = (N_MAX / CH_ROW_LLRS < 1) ? 1 : N_MAX / CH_ROW_LLRS;
  localparam int CH_ROW_W = (CH_ROWS > 1) ? $clog2(CH_ROWS) : 1;
  localparam int ROW_CHUNK_W = $clog2(CH_ROW_LLRS / PE_PER_GROUP);
  localparam int RAM_STAGE_MIN = 5;
  localparam int REG_CHUNKS = (1 << (RAM_STAGE_MIN - 1)) / PE_PER_GROUP;
  localparam int WORD_LLRS = 2 * PE_PER_GROUP;
  localparam int WORD_W = WORD_LLRS * LLR_W;
  localparam int HALF_W = PE_PER_GROUP * LLR_W;
  localparam int SLICE_BITS = 2;
  localparam int SLICES = LLR_W / SLICE_BITS;

  // words of all slots per bank, stages of one parity, with one word a slot below stage 7
  function automatic int parity_depth(input int parity);
    int depth;
    depth = 0;
    for (int s = RAM_STAGE_MIN; s < N_MAX_LOG; s++) begin
      if ((s % 2) == parity) begin
        depth += PE_GROUPS * ((s >= 7) ? (1 << (s - 7)) : 1);
      end
    end
    return (depth < 2) ? 2 : depth;
  endfunction

  localparam int DEPTH_EVEN = parity_depth(0);
  localparam int DEPTH_ODD = parity_depth(1);
  localparam int RAM_ADDR_W = $clog2((DEPTH_ODD > DEPTH_EVEN) ? DEPTH_ODD : DEPTH_EVEN);

  // control
  logic [1:0][PE_GROUPS-1:0] ram_req;
  logic [1:0][PE_GROUPS-1:0] ram_we;
  logic [1:0][PE_GROUPS-1:0][RAM_ADDR_W-1:0] ram_addr_mux;
  logic [1:0][PE_GROUPS-1:0][1:0] ram_wmask_half;
  logic [1:0][PE_GROUPS-1:0][1:0][PE_GROUPS-1:0] ram_wr_pick;
  logic ch_rd_valid;
  logic ch_rd_half;
  logic [CH_ROW_W-1:0] ch_rd_row_a;
  logic [CH_ROW_W-1:0] ch_rd_row_b;
  lmt_llr_src_e src_s1_q;
  logic rd_parity_s1_q;
  logic [PE_GROUPS-1:0][SLOT_W-1:0] rd_bank_s1_q;
  logic [PE_GROUPS-1:0][SLOT_W-1:0] copy_s1_q;
  logic [PE_GROUPS-1:0][ROW_CHUNK_W-1:0] ch_index_a;
  logic [PE_GROUPS-1:0][ROW_CHUNK_W-1:0] ch_index_b;
  logic [N_LOG_W-1:0] wr_stage_s1;
  logic [L_MAX-1:0][REG_CHUNKS-1:0][PE_GROUPS-1:0] reg_wr_pick;

  lmt_llr_ctrl #(
    .N_MAX(N_MAX),
    .RAM_ADDR_W(RAM_ADDR_W)
  ) u_ctrl (
    .clk(clk),
    .rst_n(rst_n),
    .seq_dp_start(seq_dp_start),
    .seq_dp_prep(seq_dp_prep),
    .seq_dp_step_valid_s0(seq_dp_step_valid_s0),
    .seq_dp_step_stage_s0(seq_dp_step_stage_s0),
    .seq_dp_grp_valid_s0(seq_dp_grp_valid_s0),
    .seq_dp_grp_slot_s0(seq_dp_grp_slot_s0),
    .seq_dp_grp_chunk_s0(seq_dp_grp_chunk_s0),
    .seq_dp_step_valid_s1(seq_dp_step_valid_s1),
    .seq_dp_step_leaf_s1(seq_dp_step_leaf_s1),
    .seq_dp_step_stage_s1(seq_dp_step_stage_s1),
    .seq_dp_grp_valid_s1(seq_dp_grp_valid_s1),
    .seq_dp_grp_slot_s1(seq_dp_grp_slot_s1),
    .seq_dp_grp_chunk_s1(seq_dp_grp_chunk_s1),
    .pm_dp_commit_valid(pm_dp_commit_valid),
    .pm_dp_commit_fork(pm_dp_commit_fork),
    .pm_dp_commit(pm_dp_commit),
    .ram_req(ram_req),
    .ram_we(ram_we),
    .ram_addr_mux(ram_addr_mux),
    .ram_wmask_half(ram_wmask_half),
    .ram_wr_pick(ram_wr_pick),
    .ch_rd_valid(ch_rd_valid),
    .ch_rd_half(ch_rd_half),
    .ch_rd_row_a(ch_rd_row_a),
    .ch_rd_row_b(ch_rd_row_b),
    .src_s1_q(src_s1_q),
    .rd_parity_s1_q(rd_parity_s1_q),
    .rd_bank_s1_q(rd_bank_s1_q),
    .copy_s1_q(copy_s1_q),
    .ch_index_a(ch_index_a),
    .ch_index_b(ch_index_b),
    .wr_stage_s1(wr_stage_s1),
    .reg_wr_pick(reg_wr_pick)
  );

  // path LLR banks
  logic [1:0][PE_GROUPS-1:0][WORD_W-1:0] ram_rdata;
  logic [1:0][PE_GROUPS-1:0][WORD_W-1:0] ram_wmask;
  logic [1:0][PE_GROUPS-1:0][WORD_W-1:0] ram_wdata;

  for (genvar b = 0; b < PE_GROUPS; b++) begin : g_bank
    for (genvar p = 0; p < 2; p++) begin : g_parity
      assign ram_wmask[p][b] = {
        {HALF_W{ram_wmask_half[p][b][1]}}, {HALF_W{ram_wmask_half[p][b][0]}}
      };
    end

    lmt_ram_1p #(
      .DEPTH(DEPTH_EVEN),
      .WIDTH(WORD_W),
      .IHP_MACRO(IHP_MACRO),
      .MACRO_ALWAYS(1'b1)
    ) u_even (
      .clk(clk),
      .req(ram_req[0][b]),
      .we(ram_we[0][b]),
      .addr(ram_addr_mux[0][b][$clog2(DEPTH_EVEN)-1:0]),
      .wmask(ram_wmask[0][b]),
      .wdata(ram_wdata[0][b]),
      .rdata(ram_rdata[0][b])
    );

    lmt_ram_1p #(
      .DEPTH(DEPTH_ODD),
      .WIDTH(WORD_W),
      .IHP_MACRO(IHP_MACRO),
      .MACRO_ALWAYS(1'b1)
    ) u_odd (
      .clk(clk),
      .req(ram_req[1][b]),
      .we(ram_we[1][b]),
      .addr(ram_addr_mux[1][b][$clog2(DEPTH_ODD)-1:0]),
      .wmask(ram_wmask[1][b]),
      .wdata(ram_wdata[1][b]),
      .rdata(ram_rdata[1][b])
    );
  end

  // channel memory
  logic signed [CH_ROW_LLRS-1:0][LLR_W-1:0] ch_row_a;
  logic signed [CH_ROW_LLRS-1:0][LLR_W-1:0] ch_row_b;
  logic ch_wr_busy;

  lmt_ch_mem #(
    .N_MAX(N_MAX),
    .WR_LANES(CH_WR_LANES)
  ) u_ch_mem (
    .clk(clk),
    .rst_n(rst_n),
    .rr_ch_wr_en(rr_ch_wr_en),
    .rr_ch_wr_half(rr_ch_wr_half),
    .rr_ch_wr_acc(rr_ch_wr_acc),
    .rr_ch_wr_addr(rr_ch_wr_addr),
    .rr_ch_wr_llr(rr_ch_wr_llr),
    .ch_rr_wr_busy(ch_wr_busy),
    .dp_ch_rd_valid(ch_rd_valid),
    .dp_ch_rd_half(ch_rd_half),
    .dp_ch_rd_row_a(ch_rd_row_a),
    .dp_ch_rd_row_b(ch_rd_row_b),
    .ch_dp_row_a(ch_row_a),
    .ch_dp_row_b(ch_row_b)
  );

  // Rate recovery pushes a job's token in the cycle the memory stores the job's
  // last write, so the busy flag has no user in the core.
  logic unused_ch_wr_busy;
  assign unused_ch_wr_busy = ch_wr_busy;

  // datapath slices, bit i of slice s is bit s * SLICE_BITS + i of every LLR
  logic [SLICES-1:0][CH_ROW_LLRS-1:0][SLICE_BITS-1:0] slice_ch_row_a;
  logic [SLICES-1:0][CH_ROW_LLRS-1:0][SLICE_BITS-1:0] slice_ch_row_b;
  logic [SLICES-1:0][1:0][PE_GROUPS-1:0][WORD_LLRS-1:0][SLICE_BITS-1:0] slice_ram_rdata;
  logic [SLICES-1:0][1:0][PE_GROUPS-1:0][WORD_LLRS-1:0][SLICE_BITS-1:0] slice_ram_wdata;
  logic [SLICES-1:0][PE_NUM-1:0][SLICE_BITS-1:0] slice_pe_llr_a;
  logic [SLICES-1:0][PE_NUM-1:0][SLICE_BITS-1:0] slice_pe_llr_b;
  logic [SLICES-1:0][PE_NUM-1:0][SLICE_BITS-1:0] slice_dp_llr;

  for (genvar i = 0; i < SLICES; i++) begin : g_slice
    for (genvar k = 0; k < CH_ROW_LLRS; k++) begin : g_row
      assign slice_ch_row_a[i][k] = ch_row_a[k][i*SLICE_BITS+:SLICE_BITS];
      assign slice_ch_row_b[i][k] = ch_row_b[k][i*SLICE_BITS+:SLICE_BITS];
    end

    for (genvar k = 0; k < PE_NUM; k++) begin : g_lane
      assign slice_dp_llr[i][k] = pe_dp_llr[k][i*SLICE_BITS+:SLICE_BITS];
      assign mem_pe_llr_a[k][i*SLICE_BITS+:SLICE_BITS] = slice_pe_llr_a[i][k];
      assign mem_pe_llr_b[k][i*SLICE_BITS+:SLICE_BITS] = slice_pe_llr_b[i][k];
    end

    for (genvar p = 0; p < 2; p++) begin : g_word_parity
      for (genvar b = 0; b < PE_GROUPS; b++) begin : g_word_bank
        for (genvar k = 0; k < WORD_LLRS; k++) begin : g_word
          assign slice_ram_rdata[i][p][b][k] = ram_rdata[p][b][k*LLR_W+i*SLICE_BITS+:SLICE_BITS];
          assign ram_wdata[p][b][k*LLR_W+i*SLICE_BITS+:SLICE_BITS] = slice_ram_wdata[i][p][b][k];
        end
      end
    end

    lmt_llr_slice #(
      .BITS(SLICE_BITS)
    ) u_slice (
      .clk(clk),
      .src_s1_q(src_s1_q),
      .seq_dp_step_stage_s1(seq_dp_step_stage_s1),
      .rd_parity_s1_q(rd_parity_s1_q),
      .rd_bank_s1_q(rd_bank_s1_q),
      .copy_s1_q(copy_s1_q),
      .ch_index_a(ch_index_a),
      .ch_index_b(ch_index_b),
      .ch_row_a(slice_ch_row_a[i]),
      .ch_row_b(slice_ch_row_b[i]),
      .ram_rdata(slice_ram_rdata[i]),
      .mem_pe_llr_a(slice_pe_llr_a[i]),
      .mem_pe_llr_b(slice_pe_llr_b[i]),
      .pe_dp_llr(slice_dp_llr[i]),
      .wr_stage_s1(wr_stage_s1),
      .reg_wr_pick(reg_wr_pick),
      .ram_wr_pick(ram_wr_pick),
      .ram_wdata(slice_ram_wdata[i])
    );
  end

endmodule
