// Channel memory and path LLR storage
//
// The channel memory (lmt_ch_mem) holds two halves of N_MAX channel LLRs in
// rows of 64 and is read by every path through a broadcast. Path LLRs of stages 32 and up sit in
// eight banks of single-port RAM, one macro for odd and one for even stages, and
// a word is a chunk of eight (α[k], α[k + M/2]) pairs. Chunk j of slot q's copy
// of a stage is in bank (q + j) mod 8. Stages 2 to 16 live in per-slot
// registers. Every slot has a copy-on-write pointer per stage naming the copy
// it reads, and a write always goes to the writer's own copy.
module lmt_llr_mem
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024,
  parameter bit IHP_MACRO = 1'b0,
  localparam int CHUNK_W = POS_W - 4
) (
  input logic clk,
  input logic rst_n,

  // channel memory write from rate recovery
  input logic [LANES-1:0] rr_ch_wr_en,
  input logic rr_ch_wr_half,
  input logic rr_ch_wr_acc,
  input logic [LANES-1:0][POS_W-1:0] rr_ch_wr_addr,
  input logic signed [LANES-1:0][LLR_W-1:0] rr_ch_wr_llr,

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
  localparam int CH_CHUNK_W = CHUNK_W + 1;
  localparam int ROW_CHUNKS = CH_ROW_LLRS / PE_PER_GROUP;
  localparam int ROW_CHUNK_W = $clog2(ROW_CHUNKS);
  localparam int RAM_STAGE_MIN = 5;
  localparam int REG_STAGE_MAX = RAM_STAGE_MIN - 1;
  localparam int REG_CHUNKS = (1 << REG_STAGE_MAX) / PE_PER_GROUP;
  localparam int REG_LLRS = 30;
  localparam int WORD_W = 2 * PE_PER_GROUP * LLR_W;
  localparam int HALF_W = PE_PER_GROUP * LLR_W;

  typedef enum logic [1:0] {
    SRC_NONE = 2'd0,
    SRC_CHANNEL = 2'd1,
    SRC_RAM = 2'd2,
    SRC_REG = 2'd3
  } source_e;

  // words per slot and per bank of a RAM stage
  function automatic int words_per_slot(input int stage);
    return (stage >= 7) ? (1 << (stage - 7)) : 1;
  endfunction

  function automatic int parity_depth(input int parity);
    int depth;
    depth = 0;
    for (int s = RAM_STAGE_MIN; s < N_MAX_LOG; s++) begin
      if ((s % 2) == parity) begin
        depth += PE_GROUPS * words_per_slot(s);
      end
    end
    return (depth < 2) ? 2 : depth;
  endfunction

  localparam int DEPTH_EVEN = parity_depth(0);
  localparam int DEPTH_ODD = parity_depth(1);
  localparam int RAM_ADDR_W = $clog2((DEPTH_ODD > DEPTH_EVEN) ? DEPTH_ODD : DEPTH_EVEN);

  // word address of one copy of a stage, from the chunk bits above the bank index
  function automatic logic [RAM_ADDR_W-1:0] ram_addr(input logic [N_LOG_W-1:0] stage,
                                                     input logic [SLOT_W-1:0] copy,
                                                     input logic [CHUNK_W-4:0] chunk_upper);
    logic [RAM_ADDR_W-1:0] base;
    logic [RAM_ADDR_W-1:0] offset;
    base = '0;
    for (int s = RAM_STAGE_MIN; s < N_MAX_LOG; s++) begin
      if ((s < int'(stage)) && ((s % 2) == int'(stage[0]))) begin
        base += RAM_ADDR_W'(PE_GROUPS * words_per_slot(s));
      end
    end
    offset = RAM_ADDR_W'(copy);
    if (stage >= N_LOG_W'(7)) begin
      offset = (RAM_ADDR_W'(copy) << (stage - N_LOG_W'(7))) + RAM_ADDR_W'(chunk_upper);
    end
    return base + offset;
  endfunction

  // offset of a register stage within a slot, stages 1 to 4
  function automatic int reg_offset(input int stage);
    return (1 << stage) - 2;
  endfunction

  logic [N_LOG_W-1:0] n_log2_q;
  logic ch_half_q;

  logic [L_MAX-1:0][REG_LLRS-1:0][LLR_W-1:0] reg_q;
  logic [L_MAX-1:0][N_MAX_LOG-1:0][SLOT_W-1:0] ptr_q;
  logic [L_MAX-1:0][N_MAX_LOG-1:0][SLOT_W-1:0] ptr_next;

  logic unused_inputs;
  assign unused_inputs = ^{seq_dp_prep, pm_dp_commit.bits, pm_dp_commit.info_mask,
                           pm_dp_commit.first_info, pm_dp_commit.first_bit, pm_dp_commit.last};

  // job constants
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_log2_q  <= '0;
      ch_half_q <= 1'b0;
    end else if (seq_dp_start) begin
      n_log2_q  <= seq_dp_prep.code.n_log2;
      ch_half_q <= seq_dp_prep.ch_half;
    end
  end

  // issue: copy lookup, bank and address per group
  source_e src_s0;
  logic [PE_GROUPS-1:0][SLOT_W-1:0] copy_s0;
  logic [PE_GROUPS-1:0][SLOT_W-1:0] rd_bank_s0;
  logic [PE_GROUPS-1:0][RAM_ADDR_W-1:0] rd_addr_s0;

  always_comb begin
    src_s0 = SRC_NONE;
    if (seq_dp_step_valid_s0) begin
      // the root leaf's pass step, one stage above the root, also reads the channel
      if (seq_dp_step_stage_s0 >= n_log2_q) begin
        src_s0 = SRC_CHANNEL;
      end else if (seq_dp_step_stage_s0 >= N_LOG_W'(RAM_STAGE_MIN)) begin
        src_s0 = SRC_RAM;
      end else begin
        src_s0 = SRC_REG;
      end
    end
    for (int g = 0; g < PE_GROUPS; g++) begin
      copy_s0[g] = ptr_q[seq_dp_grp_slot_s0[g]][seq_dp_step_stage_s0[$clog2(N_MAX_LOG)-1:0]];
      // A slot that the step at execute writes into this stage reads its own copy,
      // because its pointer turns to it only at the end of this cycle.
      for (int h = 0; h < PE_GROUPS; h++) begin
        if (seq_dp_step_valid_s1 && !seq_dp_step_leaf_s1 && seq_dp_grp_valid_s1[h]
            && (seq_dp_grp_slot_s1[h] == seq_dp_grp_slot_s0[g])
            && (seq_dp_step_stage_s1 == seq_dp_step_stage_s0 + N_LOG_W'(1))) begin
          copy_s0[g] = seq_dp_grp_slot_s0[g];
        end
      end
      rd_bank_s0[g] = copy_s0[g] + SLOT_W'(seq_dp_grp_chunk_s0[g]);
      rd_addr_s0[g] =
          ram_addr(seq_dp_step_stage_s0, copy_s0[g], seq_dp_grp_chunk_s0[g][CHUNK_W-1:3]);
    end
  end

  // execute: bank and address of each group's result
  logic [N_LOG_W-1:0] wr_stage_s1;
  source_e dst_s1;
  logic [PE_GROUPS-1:0] wr_upper_s1;
  logic [PE_GROUPS-1:0][SLOT_W-1:0] wr_bank_s1;
  logic [PE_GROUPS-1:0][RAM_ADDR_W-1:0] wr_addr_s1;
  logic [CHUNK_W-1:0] wr_chunk;

  always_comb begin
    wr_stage_s1 = seq_dp_step_stage_s1 - N_LOG_W'(1);
    dst_s1 = SRC_NONE;
    // a leaf's LLRs go only to the leaf reduction, so a leaf step writes nothing
    if (seq_dp_step_valid_s1 && !seq_dp_step_leaf_s1) begin
      if (wr_stage_s1 >= N_LOG_W'(RAM_STAGE_MIN)) begin
        dst_s1 = SRC_RAM;
      end else if (wr_stage_s1 != '0) begin
        dst_s1 = SRC_REG;
      end
    end
    wr_chunk = '0;
    for (int g = 0; g < PE_GROUPS; g++) begin
      // the upper half of the target stage folds onto the b side of its chunks
      wr_chunk = seq_dp_grp_chunk_s1[g] & CHUNK_W'((1 << (wr_stage_s1 - N_LOG_W'(4))) - 1);
      wr_upper_s1[g] = seq_dp_grp_chunk_s1[g][3'(wr_stage_s1-N_LOG_W'(4))];
      wr_bank_s1[g] = seq_dp_grp_slot_s1[g] + SLOT_W'(wr_chunk);
      wr_addr_s1[g] = ram_addr(wr_stage_s1, seq_dp_grp_slot_s1[g], wr_chunk[CHUNK_W-1:3]);
    end
  end

  // path LLR banks
  logic [PE_GROUPS-1:0][SLOT_W-1:0] rd_bank_s1_q;
  logic [PE_GROUPS-1:0][SLOT_W-1:0] copy_s1_q;
  logic rd_parity_s1_q;
  source_e src_s1_q;
  logic [1:0][PE_GROUPS-1:0][WORD_W-1:0] ram_rdata;
  logic [1:0][PE_GROUPS-1:0] ram_req;
  logic [1:0][PE_GROUPS-1:0] ram_we;
  logic [1:0][PE_GROUPS-1:0][RAM_ADDR_W-1:0] ram_addr_mux;
  logic [1:0][PE_GROUPS-1:0][WORD_W-1:0] ram_wmask;
  logic [1:0][PE_GROUPS-1:0][WORD_W-1:0] ram_wdata;

  always_comb begin
    ram_req = '0;
    ram_we = '0;
    ram_addr_mux = '0;
    ram_wmask = '0;
    ram_wdata = '0;
    for (int p = 0; p < 2; p++) begin
      for (int b = 0; b < PE_GROUPS; b++) begin
        for (int g = 0; g < PE_GROUPS; g++) begin
          // reads, broadcast reads share the address
          if ((src_s0 == SRC_RAM) && seq_dp_grp_valid_s0[g] && (int'(seq_dp_step_stage_s0[0]) == p)
              && (int'(rd_bank_s0[g]) == b)) begin
            ram_req[p][b] = 1'b1;
            ram_addr_mux[p][b] |= rd_addr_s0[g];
          end
          // writes, a and b sides of one word may come from two groups
          if ((dst_s1 == SRC_RAM) && seq_dp_grp_valid_s1[g] && (int'(wr_stage_s1[0]) == p)
              && (int'(wr_bank_s1[g]) == b)) begin
            ram_we[p][b] = 1'b1;
            if (wr_upper_s1[g]) begin
              ram_wmask[p][b][HALF_W+:HALF_W] = '1;
              ram_wdata[p][b][HALF_W+:HALF_W] = pe_dp_llr[g*PE_PER_GROUP+:PE_PER_GROUP];
            end else begin
              ram_wmask[p][b][0+:HALF_W] = '1;
              ram_wdata[p][b][0+:HALF_W] = pe_dp_llr[g*PE_PER_GROUP+:PE_PER_GROUP];
            end
          end
        end
        if (ram_we[p][b]) begin
          ram_req[p][b] = 1'b1;
          ram_addr_mux[p][b] = '0;
          for (int g = 0; g < PE_GROUPS; g++) begin
            if ((dst_s1 == SRC_RAM) && seq_dp_grp_valid_s1[g] && (int'(wr_bank_s1[g]) == b)) begin
              ram_addr_mux[p][b] |= wr_addr_s1[g];
            end
          end
        end
      end
    end
  end

  for (genvar b = 0; b < PE_GROUPS; b++) begin : g_bank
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

  // issue to execute
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank_s1_q <= '0;
      copy_s1_q <= '0;
      rd_parity_s1_q <= 1'b0;
      src_s1_q <= SRC_NONE;
    end else begin
      src_s1_q <= src_s0;
      if (seq_dp_step_valid_s0) begin
        rd_bank_s1_q <= rd_bank_s0;
        copy_s1_q <= copy_s0;
        rd_parity_s1_q <= seq_dp_step_stage_s0[0];
      end
    end
  end

  // channel memory
  logic ch_rd_valid;
  logic [CH_ROW_W-1:0] ch_rd_row_a;
  logic [CH_ROW_W-1:0] ch_rd_row_b;
  logic signed [CH_ROW_LLRS-1:0][LLR_W-1:0] ch_row_a;
  logic signed [CH_ROW_LLRS-1:0][LLR_W-1:0] ch_row_b;
  logic ch_wr_busy;
  logic [CH_CHUNK_W-1:0] ch_b_offset;
  logic [PE_GROUPS-1:0][CH_CHUNK_W-1:0] ch_chunk_b;

  lmt_ch_mem #(
    .N_MAX(N_MAX)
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
    .dp_ch_rd_half(ch_half_q),
    .dp_ch_rd_row_a(ch_rd_row_a),
    .dp_ch_rd_row_b(ch_rd_row_b),
    .ch_dp_row_a(ch_row_a),
    .ch_dp_row_b(ch_row_b)
  );

  // Rate recovery pushes a job's token in the cycle the memory stores the job's
  // last write, so the busy flag has no user in the core.
  logic unused_ch_wr_busy;
  assign unused_ch_wr_busy = ch_wr_busy;

  // A root step reads one a-row and one b-row (N/2 further on). Every valid
  // group of the step has the same rows, so we OR their row fields.
  assign ch_rd_valid = (src_s1_q == SRC_CHANNEL);
  assign ch_b_offset = CH_CHUNK_W'(1) << (n_log2_q - N_LOG_W'(4));

  always_comb begin
    ch_rd_row_a = '0;
    ch_rd_row_b = '0;
    for (int g = 0; g < PE_GROUPS; g++) begin
      ch_chunk_b[g] = CH_CHUNK_W'(seq_dp_grp_chunk_s1[g]) + ch_b_offset;
      if (seq_dp_grp_valid_s1[g]) begin
        ch_rd_row_a |= CH_ROW_W'(seq_dp_grp_chunk_s1[g] >> ROW_CHUNK_W);
        ch_rd_row_b |= CH_ROW_W'(ch_chunk_b[g] >> ROW_CHUNK_W);
      end
    end
  end

  // operand select
  logic [N_LOG_W-1:0] rd_stage_s1;
  logic [WORD_W-1:0] ram_word;
  logic [REG_LLRS-1:0][LLR_W-1:0] reg_slot;
  logic [ROW_CHUNK_W-1:0] ch_index_a;
  logic [ROW_CHUNK_W-1:0] ch_index_b;

  assign rd_stage_s1 = seq_dp_step_stage_s1;

  // Register stages are read by slot first and then by a constant offset per stage.
  always_comb begin
    mem_pe_llr_a = '0;
    mem_pe_llr_b = '0;
    ram_word = '0;
    reg_slot = '0;
    ch_index_a = '0;
    ch_index_b = '0;
    for (int g = 0; g < PE_GROUPS; g++) begin
      ch_index_a = seq_dp_grp_chunk_s1[g][ROW_CHUNK_W-1:0];
      ch_index_b = ch_chunk_b[g][ROW_CHUNK_W-1:0];
      ram_word   = ram_rdata[rd_parity_s1_q][rd_bank_s1_q[g]];
      reg_slot   = reg_q[copy_s1_q[g]];
      for (int l = 0; l < PE_PER_GROUP; l++) begin
        case (src_s1_q)
          SRC_CHANNEL: begin
            mem_pe_llr_a[g*PE_PER_GROUP+l] = ch_row_a[ch_index_a*PE_PER_GROUP+l];
            mem_pe_llr_b[g*PE_PER_GROUP+l] = ch_row_b[ch_index_b*PE_PER_GROUP+l];
          end
          SRC_RAM: begin
            mem_pe_llr_a[g*PE_PER_GROUP+l] = ram_word[l*LLR_W+:LLR_W];
            mem_pe_llr_b[g*PE_PER_GROUP+l] = ram_word[HALF_W+l*LLR_W+:LLR_W];
          end
          SRC_REG: begin
            for (int s = 1; s <= REG_STAGE_MAX; s++) begin
              if ((rd_stage_s1 == N_LOG_W'(s)) && (l < (1 << (s - 1)))) begin
                mem_pe_llr_a[g*PE_PER_GROUP+l] = reg_slot[reg_offset(s)+l];
                mem_pe_llr_b[g*PE_PER_GROUP+l] = reg_slot[reg_offset(s)+(1<<(s-1))+l];
              end
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Register stages, written by the slot's own groups. Each LLR takes the lane
  // of its position from the one group that writes its slot and chunk, rather
  // than a write at a computed offset, so a flip-flop sees eight writers, not 64.
  logic [L_MAX-1:0][REG_CHUNKS-1:0][PE_GROUPS-1:0] reg_wr_hit;

  always_comb begin
    for (int q = 0; q < L_MAX; q++) begin
      for (int c = 0; c < REG_CHUNKS; c++) begin
        for (int g = 0; g < PE_GROUPS; g++) begin
          reg_wr_hit[q][c][g] = (dst_s1 == SRC_REG) && seq_dp_grp_valid_s1[g]
              && (seq_dp_grp_slot_s1[g] == SLOT_W'(q)) && (seq_dp_grp_chunk_s1[g] == CHUNK_W'(c));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < L_MAX; q++) begin
      for (int s = 1; s <= REG_STAGE_MAX; s++) begin
        if (wr_stage_s1 == N_LOG_W'(s)) begin
          for (int i = 0; i < (1 << s); i++) begin
            for (int g = 0; g < PE_GROUPS; g++) begin
              if (reg_wr_hit[q][i/PE_PER_GROUP][g]) begin
                reg_q[q][reg_offset(s)+i] <= pe_dp_llr[g*PE_PER_GROUP+i%PE_PER_GROUP];
              end
            end
          end
        end
      end
    end
  end

  // Copy-on-write pointers. A fork copies the parent's pointers from the old
  // state, and a write of a stage then points that stage back to the writer.
  logic [L_MAX-1:0] ptr_own;

  always_comb begin
    ptr_own = '0;
    for (int g = 0; g < PE_GROUPS; g++) begin
      if ((dst_s1 != SRC_NONE) && seq_dp_grp_valid_s1[g]) begin
        ptr_own[seq_dp_grp_slot_s1[g]] = 1'b1;
      end
    end
    ptr_next = ptr_q;
    for (int q = 0; q < L_MAX; q++) begin
      if (pm_dp_commit_valid && pm_dp_commit_fork && pm_dp_commit.slot_valid[q]) begin
        ptr_next[q] = ptr_q[pm_dp_commit.src_slot[q]];
      end
      for (int s = 0; s < N_MAX_LOG; s++) begin
        if (ptr_own[q] && (wr_stage_s1 == N_LOG_W'(s))) begin
          ptr_next[q][s] = SLOT_W'(q);
        end
      end
    end
    if (seq_dp_start) begin
      for (int q = 0; q < L_MAX; q++) begin
        for (int s = 0; s < N_MAX_LOG; s++) begin
          ptr_next[q][s] = SLOT_W'(q);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < L_MAX; q++) begin
        for (int s = 0; s < N_MAX_LOG; s++) begin
          ptr_q[q][s] <= SLOT_W'(q);
        end
      end
    end else begin
      ptr_q <= ptr_next;
    end
  end

endmodule
