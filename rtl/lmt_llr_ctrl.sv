// Path LLR memory control
//
// At issue we look up the copy each group reads and turn it into a bank and a
// word address, and at execute we do the same for each group's result, which
// always goes to the writer's own copy. From these we drive the bank ports and
// the per-group selects that the datapath slices share, and we keep the
// copy-on-write pointers.
module lmt_llr_ctrl
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024,
  parameter int RAM_ADDR_W = 6,
  localparam int CHUNK_W = POS_W - 4,
  localparam int N_MAX_LOG = $clog2(N_MAX),
  localparam int CH_ROWS = (N_MAX / CH_ROW_LLRS < 1) ? 1 : N_MAX / CH_ROW_LLRS,
  localparam int CH_ROW_W = (CH_ROWS > 1) ? $clog2(CH_ROWS) : 1,
  localparam int ROW_CHUNK_W = $clog2(CH_ROW_LLRS / PE_PER_GROUP),
  localparam int REG_STAGE_MAX = 4,
  localparam int REG_CHUNKS = (1 << REG_STAGE_MAX) / PE_PER_GROUP
) (
  input logic clk,
  input logic rst_n,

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

  // leaf commit, pointer copy on a fork
  input logic pm_dp_commit_valid,
  input logic pm_dp_commit_fork,
  input lmt_dec_t pm_dp_commit,

  // bank ports by parity and bank
  output logic [1:0][PE_GROUPS-1:0] ram_req,
  output logic [1:0][PE_GROUPS-1:0] ram_we,
  output logic [1:0][PE_GROUPS-1:0][RAM_ADDR_W-1:0] ram_addr_mux,
  output logic [1:0][PE_GROUPS-1:0][1:0] ram_wmask_half,
  output logic [1:0][PE_GROUPS-1:0][1:0][PE_GROUPS-1:0] ram_wr_pick,

  // channel memory rows
  output logic ch_rd_valid,
  output logic ch_rd_half,
  output logic [CH_ROW_W-1:0] ch_rd_row_a,
  output logic [CH_ROW_W-1:0] ch_rd_row_b,

  // operand selects at execute
  output lmt_llr_src_e src_s1_q,
  output logic rd_parity_s1_q,
  output logic [PE_GROUPS-1:0][SLOT_W-1:0] rd_bank_s1_q,
  output logic [PE_GROUPS-1:0][SLOT_W-1:0] copy_s1_q,
  output logic [PE_GROUPS-1:0][ROW_CHUNK_W-1:0] ch_index_a,
  output logic [PE_GROUPS-1:0][ROW_CHUNK_W-1:0] ch_index_b,

  // register stage writes
  output logic [N_LOG_W-1:0] wr_stage_s1,
  output logic [L_MAX-1:0][REG_CHUNKS-1:0][PE_GROUPS-1:0] reg_wr_pick
);

  localparam int RAM_STAGE_MIN = REG_STAGE_MAX + 1;
  localparam int CH_CHUNK_W = CHUNK_W + 1;

  // words per slot and per bank of a RAM stage
  function automatic int words_per_slot(input int stage);
    return (stage >= 7) ? (1 << (stage - 7)) : 1;
  endfunction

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

  logic [N_LOG_W-1:0] n_log2_q;
  logic ch_half_q;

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
  lmt_llr_src_e src_s0;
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
  lmt_llr_src_e dst_s1;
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

  // bank ports, with the write data selects of each half word
  logic [1:0][PE_GROUPS-1:0][1:0][PE_GROUPS-1:0] ram_wr_sel;

  always_comb begin
    ram_req = '0;
    ram_we = '0;
    ram_addr_mux = '0;
    ram_wmask_half = '0;
    ram_wr_sel = '0;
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
            ram_wmask_half[p][b][wr_upper_s1[g]] = 1'b1;
            ram_wr_sel[p][b][wr_upper_s1[g]][g] = 1'b1;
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

  // A root step reads one a-row and one b-row (N/2 further on). Every valid
  // group of the step has the same rows, so we OR their row fields.
  logic [CH_CHUNK_W-1:0] ch_b_offset;
  logic [PE_GROUPS-1:0][CH_CHUNK_W-1:0] ch_chunk_b;

  assign ch_rd_valid = (src_s1_q == SRC_CHANNEL);
  assign ch_rd_half  = ch_half_q;
  assign ch_b_offset = CH_CHUNK_W'(1) << (n_log2_q - N_LOG_W'(4));

  always_comb begin
    ch_rd_row_a = '0;
    ch_rd_row_b = '0;
    for (int g = 0; g < PE_GROUPS; g++) begin
      ch_chunk_b[g] = CH_CHUNK_W'(seq_dp_grp_chunk_s1[g]) + ch_b_offset;
      ch_index_a[g] = seq_dp_grp_chunk_s1[g][ROW_CHUNK_W-1:0];
      ch_index_b[g] = ch_chunk_b[g][ROW_CHUNK_W-1:0];
      if (seq_dp_grp_valid_s1[g]) begin
        ch_rd_row_a |= CH_ROW_W'(seq_dp_grp_chunk_s1[g] >> ROW_CHUNK_W);
        ch_rd_row_b |= CH_ROW_W'(ch_chunk_b[g] >> ROW_CHUNK_W);
      end
    end
  end

  logic [N_LOG_W-1:0] rd_stage_s1;

  assign rd_stage_s1 = seq_dp_step_stage_s1;

  // register stage writes of each slot, chunk and group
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

  // Of several groups that write one half word or one register chunk, the
  // last one wins. We resolve that here once, so that the slices select their
  // data with a one-hot AND-OR rather than a priority chain per bit.
  logic [1:0][PE_GROUPS-1:0][1:0] ram_wr_taken;
  logic [L_MAX-1:0][REG_CHUNKS-1:0] reg_wr_taken;

  always_comb begin
    ram_wr_taken = '0;
    reg_wr_taken = '0;
    for (int g = PE_GROUPS - 1; g >= 0; g--) begin
      for (int p = 0; p < 2; p++) begin
        for (int b = 0; b < PE_GROUPS; b++) begin
          for (int h = 0; h < 2; h++) begin
            ram_wr_pick[p][b][h][g] = ram_wr_sel[p][b][h][g] && !ram_wr_taken[p][b][h];
            ram_wr_taken[p][b][h] |= ram_wr_sel[p][b][h][g];
          end
        end
      end
      for (int q = 0; q < L_MAX; q++) begin
        for (int c = 0; c < REG_CHUNKS; c++) begin
          reg_wr_pick[q][c][g] = reg_wr_hit[q][c][g] && !reg_wr_taken[q][c];
          reg_wr_taken[q][c] |= reg_wr_hit[q][c][g];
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
