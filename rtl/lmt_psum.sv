// Partial sums, message rows and slot log
//
// Every slot keeps, per stage t, the 2^t partial sums of the last finished left
// child at that stage, read through a per-stage copy-on-write pointer. When a
// leaf commits we combine its partial sums with the stored left siblings up the
// chain of right children in the same cycle and store the result at the first
// stage where the node is a left child. Message rows and the slot log are
// double-buffered with user counts, and the result writer reads two log entries
// and two 32-bit row blocks a cycle.
module lmt_psum
  import lmt_pkg::*;
#(
  parameter int N_MAX = 1024,
  parameter bit IHP_MACRO = 1'b0,
  localparam int CHUNK_W = POS_W - 4,
  localparam int BLOCK_W = POS_W - $clog2(LEAF_MAX)
) (
  input logic clk,
  input logic rst_n,

  // job start
  input logic seq_dp_start,
  input lmt_prep_t seq_dp_prep,
  output logic [1:0] psum_seq_msg_free,

  // left partial sums for G steps
  input logic seq_dp_step_valid_s1,
  input logic seq_dp_step_g_s1,
  input logic [N_LOG_W-1:0] seq_dp_step_stage_s1,
  input logic [PE_GROUPS-1:0] seq_dp_grp_valid_s1,
  input logic [PE_GROUPS-1:0][SLOT_W-1:0] seq_dp_grp_slot_s1,
  input logic [PE_GROUPS-1:0][CHUNK_W-1:0] seq_dp_grp_chunk_s1,
  output logic [PE_NUM-1:0] psum_pe_beta,

  // leaf commit
  input logic pm_dp_commit_valid,
  input logic pm_dp_commit_fork,
  input logic [LEAF_LOG_W-1:0] pm_dp_commit_size_log2,
  input lmt_dec_t pm_dp_commit,

  // slot log read, an even and an odd entry a read
  input logic rw_psum_log_rd_en,
  input logic rw_psum_log_half,
  input logic [CNT_W-2:0] rw_psum_log_addr,
  output lmt_slot_log_t [1:0] psum_rw_log,
  output logic [CNT_W-1:0] psum_rw_log_count,

  // message row read, two blocks of 32 bits a read
  input logic rw_psum_blk_rd_en,
  input logic rw_psum_blk_half,
  input logic [1:0][SLOT_W-1:0] rw_psum_blk_slot,
  input logic [1:0][BLOCK_W-1:0] rw_psum_blk_index,
  output logic [1:0][LEAF_MAX-1:0] psum_rw_blk_bits,

  // message half release
  input logic rw_psum_msg_release,
  input logic rw_psum_msg_release_half
);

  localparam int N_MAX_LOG = $clog2(N_MAX);
  // A row holds N_MAX - 1 bits. Its read view is padded to N_MAX so that a copy
  // is selected by a power-of-two stride, which keeps the row muxes free of
  // multipliers.
  localparam int PSUM_W = N_MAX;
  localparam int LEFT_W = N_MAX / 2;
  localparam int LEFT_CHUNKS = LEFT_W / PE_PER_GROUP;
  localparam int LEAF_LOG_MAX = $clog2(LEAF_MAX);
  localparam int LOG_W = $bits(lmt_slot_log_t);
  localparam int USERS_W = 2;

  function automatic int stage_offset(input int stage);
    return (1 << stage) - 1;
  endfunction

  // β = u G of a leaf of 2^size_log2 bits
  function automatic logic [LEAF_MAX-1:0] leaf_transform(input logic [LEAF_MAX-1:0] bits,
                                                         input logic [LEAF_LOG_W-1:0] size_log2);
    logic [LEAF_MAX-1:0] word;
    word = bits;
    for (int level = 0; level < LEAF_LOG_MAX; level++) begin
      if (level < int'(size_log2)) begin
        for (int i = 0; i < LEAF_MAX; i++) begin
          if (((i >> level) & 1) == 0) begin
            word[i] = word[i] ^ word[i+(1<<level)];
          end
        end
      end
    end
    return word;
  endfunction

  logic [L_MAX-1:0][PSUM_W-2:0] psum_q;
  logic [L_MAX-1:0][PSUM_W-1:0] psum_row;
  logic [L_MAX-1:0][N_MAX_LOG-1:0][SLOT_W-1:0] ptr_q;
  logic msg_half_q;
  logic [1:0][USERS_W-1:0] users_q;
  logic [1:0][CNT_W-1:0] log_count_q;
  logic [1:0][L_MAX-1:0][N_MAX-1:0] msg_q;

  // job state and message half users
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_half_q <= 1'b0;
      users_q <= '0;
      log_count_q <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if ((seq_dp_start && (int'(seq_dp_prep.msg_half) == h))
            != (rw_psum_msg_release && (int'(rw_psum_msg_release_half) == h))) begin
          users_q[h] <= (seq_dp_start && (int'(seq_dp_prep.msg_half) == h)) ? users_q[h] + 1'b1
                                                                             : users_q[h] - 1'b1;
        end
      end
      if (seq_dp_start) begin
        msg_half_q <= seq_dp_prep.msg_half;
        log_count_q[seq_dp_prep.msg_half] <= '0;
      end else if (pm_dp_commit_valid && pm_dp_commit_fork) begin
        log_count_q[msg_half_q] <= log_count_q[msg_half_q] + 1'b1;
      end
    end
  end

  assign psum_seq_msg_free[0] = (users_q[0] == '0);
  assign psum_seq_msg_free[1] = (users_q[1] == '0);

  // Left partial sums of G steps, bit i of the stage for lane i of the step.
  // We pick the stage in every copy first, since it is common to all groups,
  // then each group's copy and chunk. Bits past the stage read as zero.
  logic [N_LOG_W-1:0] left_stage;
  logic [L_MAX-1:0][N_MAX_LOG-1:0][LEFT_W-1:0] left_slice;
  logic [L_MAX-1:0][LEFT_CHUNKS-1:0][PE_PER_GROUP-1:0] left_stage_bits;
  logic [PE_GROUPS-1:0][PE_PER_GROUP-1:0] left_word;

  assign left_stage = seq_dp_step_stage_s1 - N_LOG_W'(1);

  for (genvar q = 0; q < L_MAX; q++) begin : g_row
    assign psum_row[q] = {1'b0, psum_q[q]};
  end

  for (genvar q = 0; q < L_MAX; q++) begin : g_left_copy
    for (genvar t = 0; t < N_MAX_LOG; t++) begin : g_left_stage
      assign left_slice[q][t] = LEFT_W'(psum_row[q][stage_offset(t)+:(1<<t)]);
    end
    assign left_stage_bits[q] = left_slice[q][left_stage[$clog2(N_MAX_LOG)-1:0]];
  end

  always_comb begin
    psum_pe_beta = '0;
    for (int g = 0; g < PE_GROUPS; g++) begin
      left_word[g] = left_stage_bits[ptr_q[seq_dp_grp_slot_s1[g]][left_stage[$clog2(N_MAX_LOG)-1:0]]
          ][seq_dp_grp_chunk_s1[g][$clog2(LEFT_CHUNKS)-1:0]];
      if (seq_dp_step_valid_s1 && seq_dp_step_g_s1 && seq_dp_grp_valid_s1[g]) begin
        psum_pe_beta[g*PE_PER_GROUP+:PE_PER_GROUP] = left_word[g];
      end
    end
  end

  // commit: combine up the chain of right children
  logic [L_MAX-1:0][ LEAF_MAX-1:0] leaf_beta;
  logic [L_MAX-1:0][N_MAX_LOG-1:0] store_en;

  for (genvar q = 0; q < L_MAX; q++) begin : g_slot
    logic [SLOT_W-1:0] parent;
    logic [PSUM_W-2:0] view;

    assign parent = pm_dp_commit.src_slot[q];
    assign leaf_beta[q] = leaf_transform(pm_dp_commit.bits[q], pm_dp_commit_size_log2);

    for (genvar t = 0; t < N_MAX_LOG; t++) begin : g_view
      assign view[stage_offset(t)+:(1<<t)] = psum_row[ptr_q[parent][t]][stage_offset(t)+:(1<<t)];
    end

    // beta: partial sums of the node at stage t, chain: that node is on the right chain of a
    // leaf of up to 32 bits. An R0 leaf above 32 bits has its own chain (wide), which starts at
    // the leaf's stage with zero sums, and reach is either chain.
    for (genvar t = 0; t < N_MAX_LOG; t++) begin : g_chain
      logic [(1<<t)-1:0] beta;
      logic chain;
      logic wide;
      logic reach;

      if (t == 0) begin : g_first
        assign beta  = leaf_beta[q][0];
        assign chain = (pm_dp_commit_size_log2 == '0);
        assign wide  = 1'b0;
      end else if (t <= LEAF_LOG_MAX) begin : g_leaf
        assign beta = (int'(pm_dp_commit_size_log2) == t)
                      ? leaf_beta[q][(1<<t)-1:0]
                      : {g_chain[t-1].beta, g_chain[t-1].beta ^ view[stage_offset(
            t-1
        )+:(1<<(t-1))]};
        assign chain = (int'(pm_dp_commit_size_log2) == t)
                       || (g_chain[t-1].chain && pm_dp_commit.first_bit[t-1]);
        assign wide = 1'b0;
      end else begin : g_upper
        logic start;

        assign start = (int'(pm_dp_commit_size_log2) == t);
        assign beta = start ? '0 : {g_chain[t-1].beta, g_chain[t-1].beta ^ view[stage_offset(
            t-1
        )+:(1<<(t-1))]};
        assign chain = g_chain[t-1].chain && pm_dp_commit.first_bit[t-1];
        assign wide = start || (g_chain[t-1].wide && pm_dp_commit.first_bit[t-1]);
      end

      assign reach = chain || wide;
      assign store_en[q][t] = pm_dp_commit_valid && pm_dp_commit.slot_valid[q] && reach
                              && !pm_dp_commit.first_bit[t];

      always_ff @(posedge clk) begin
        if (store_en[q][t]) begin
          psum_q[q][stage_offset(t)+:(1<<t)] <= beta;
        end
      end
    end
  end

  // copy-on-write pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < L_MAX; q++) begin
        for (int t = 0; t < N_MAX_LOG; t++) begin
          ptr_q[q][t] <= SLOT_W'(q);
        end
      end
    end else if (seq_dp_start) begin
      for (int q = 0; q < L_MAX; q++) begin
        for (int t = 0; t < N_MAX_LOG; t++) begin
          ptr_q[q][t] <= SLOT_W'(q);
        end
      end
    end else if (pm_dp_commit_valid) begin
      for (int q = 0; q < L_MAX; q++) begin
        if (pm_dp_commit.slot_valid[q]) begin
          for (int t = 0; t < N_MAX_LOG; t++) begin
            ptr_q[q][t] <= store_en[q][t] ? SLOT_W'(q) : ptr_q[pm_dp_commit.src_slot[q]][t];
          end
        end
      end
    end
  end

  // message rows
  // A leaf of up to 32 bits never crosses an aligned 32-bit block, so its bits
  // are shifted into block position once and repeated over all blocks, and a
  // block decode masks the write. Larger leaves are R0 and write nothing.
  localparam int BLOCKS = N_MAX / LEAF_MAX;
  localparam int BLOCK_LOG = $clog2(LEAF_MAX);

  logic [LEAF_MAX-1:0] msg_wr_lane;
  logic [POS_W-BLOCK_LOG-1:0] msg_wr_block;
  logic [N_MAX-1:0] msg_wr_mask;
  logic [L_MAX-1:0][N_MAX-1:0] msg_wr_data;

  assign msg_wr_lane  = pm_dp_commit.info_mask << pm_dp_commit.first_bit[BLOCK_LOG-1:0];
  assign msg_wr_block = pm_dp_commit.first_bit[POS_W-1:BLOCK_LOG];

  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      msg_wr_mask[b*LEAF_MAX+:LEAF_MAX] =
          (msg_wr_block == (POS_W - BLOCK_LOG)'(b)) ? msg_wr_lane : '0;
    end
    for (int q = 0; q < L_MAX; q++) begin
      msg_wr_data[q] = {BLOCKS{pm_dp_commit.bits[q] << pm_dp_commit.first_bit[BLOCK_LOG-1:0]}};
    end
  end

  always_ff @(posedge clk) begin
    if (pm_dp_commit_valid) begin
      for (int q = 0; q < L_MAX; q++) begin
        if (pm_dp_commit.slot_valid[q]) begin
          msg_q[msg_half_q][q] <= (msg_q[msg_half_q][q] & ~msg_wr_mask)
              | (msg_wr_data[q] & msg_wr_mask);
        end
      end
    end
  end

  // two row blocks a read for the traceback
  always_ff @(posedge clk) begin
    if (rw_psum_blk_rd_en) begin
      for (int r = 0; r < 2; r++) begin
        psum_rw_blk_bits[r] <= msg_q[rw_psum_blk_half][rw_psum_blk_slot[r]][rw_psum_blk_index[r]*LEAF_MAX+:LEAF_MAX];
      end
    end
  end

  // Slot log, one macro per half so traceback and decode never share a port. A
  // word holds an even entry in its low half and the next odd entry in its high
  // half, and a write masks the other half.
  localparam int PAIR_DEPTH = N_MAX / 2;
  localparam int PAIR_AW = $clog2(PAIR_DEPTH);

  lmt_slot_log_t log_entry;
  logic [1:0][1:0][LOG_W-1:0] log_rdata;
  logic log_rd_half_q;

  always_comb begin
    log_entry.first_bit = pm_dp_commit.first_bit;
    log_entry.parent = pm_dp_commit.src_slot;
  end

  for (genvar h = 0; h < 2; h++) begin : g_log
    logic log_write;
    logic log_read;
    logic log_odd;

    assign log_write = pm_dp_commit_valid && pm_dp_commit_fork && (int'(msg_half_q) == h);
    assign log_read  = rw_psum_log_rd_en && (int'(rw_psum_log_half) == h);
    assign log_odd   = log_count_q[h][0];

    lmt_ram_1p #(
      .DEPTH(PAIR_DEPTH),
      .WIDTH(2 * LOG_W),
      .IHP_MACRO(IHP_MACRO)
    ) u_log (
      .clk(clk),
      .req(log_write || log_read),
      .we(log_write),
      .addr(log_write ? log_count_q[h][PAIR_AW:1] : rw_psum_log_addr[PAIR_AW-1:0]),
      .wmask(log_odd ? {{LOG_W{1'b1}}, {LOG_W{1'b0}}} : {{LOG_W{1'b0}}, {LOG_W{1'b1}}}),
      .wdata({log_entry, log_entry}),
      .rdata(log_rdata[h])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_rd_half_q <= 1'b0;
    end else if (rw_psum_log_rd_en) begin
      log_rd_half_q <= rw_psum_log_half;
    end
  end

  assign psum_rw_log = log_rdata[log_rd_half_q];
  assign psum_rw_log_count = log_count_q[rw_psum_log_half];

  logic unused_inputs;
  assign unused_inputs = ^{seq_dp_prep, pm_dp_commit.first_info, pm_dp_commit.last,
                           rw_psum_log_addr};

endmodule
