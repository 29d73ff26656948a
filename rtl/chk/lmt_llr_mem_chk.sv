// Path LLR bank and pointer checks
module lmt_llr_mem_chk
  import lmt_pkg::*;
#(
  parameter int RAM_ADDR_W = 6,
  parameter int N_MAX_LOG = 10,
  parameter int CHUNK_W = 6
) (
  input logic clk,
  input logic rst_n,
  input logic seq_dp_start,
  input logic rd_ram_s0,
  input logic rd_parity_s0,
  input logic [PE_GROUPS-1:0] rd_valid_s0,
  input logic [PE_GROUPS-1:0][SLOT_W-1:0] rd_bank_s0,
  input logic [PE_GROUPS-1:0][RAM_ADDR_W-1:0] rd_addr_s0,
  input logic wr_ram_s1,
  input logic wr_parity_s1,
  input logic [PE_GROUPS-1:0] wr_valid_s1,
  input logic [PE_GROUPS-1:0] wr_upper_s1,
  input logic [PE_GROUPS-1:0][SLOT_W-1:0] wr_bank_s1,
  input logic [PE_GROUPS-1:0][RAM_ADDR_W-1:0] wr_addr_s1,
  input logic ch_rd_valid,
  input logic [PE_GROUPS-1:0] ch_rd_group,
  input logic [PE_GROUPS-1:0][CHUNK_W-1:0] ch_rd_chunk,
  input logic pm_dp_commit_valid,
  input logic pm_dp_commit_fork,
  input logic [L_MAX-1:0] commit_slot_valid,
  input logic [L_MAX-1:0][SLOT_W-1:0] commit_src_slot,
  input logic wr_rows_s1,
  input logic [N_LOG_W-1:0] wr_stage_s1,
  input logic [PE_GROUPS-1:0][SLOT_W-1:0] wr_slot_s1,
  input logic rd_rows_s1,
  input logic [N_LOG_W-1:0] rd_stage_s1,
  input logic [PE_GROUPS-1:0][SLOT_W-1:0] rd_slot_s1,
  input logic [PE_GROUPS-1:0][SLOT_W-1:0] rd_copy_s1,
  input logic [L_MAX-1:0][N_MAX_LOG-1:0][SLOT_W-1:0] ptr_q
);

  // assertions start at the first reset, because state before it is random
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // one address per bank: broadcast reads share it, writes fill distinct halves of one word
  for (genvar g = 0; g < PE_GROUPS; g++) begin : g_first
    for (genvar h = g + 1; h < PE_GROUPS; h++) begin : g_second
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rd_ram_s0 && rd_valid_s0[g] && rd_valid_s0[h] && (rd_bank_s0[g] == rd_bank_s0[h])
        |-> rd_addr_s0[g] == rd_addr_s0[h]);
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        wr_ram_s1 && wr_valid_s1[g] && wr_valid_s1[h] && (wr_bank_s1[g] == wr_bank_s1[h])
        |-> (wr_addr_s1[g] == wr_addr_s1[h]) && (wr_upper_s1[g] != wr_upper_s1[h]));
    end
  end

  // the single-port macros never see a read and a write in one cycle
  for (genvar g = 0; g < PE_GROUPS; g++) begin : g_port
    for (genvar h = 0; h < PE_GROUPS; h++) begin : g_other
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rd_ram_s0 && wr_ram_s1 && rd_valid_s0[g] && wr_valid_s1[h] && (rd_parity_s0 == wr_parity_s1)
        |-> rd_bank_s0[g] != wr_bank_s1[h]);
    end
  end

  // the groups of a root step read one a-row of the channel memory
  localparam int ROW_CHUNK_W = $clog2(CH_ROW_LLRS / PE_PER_GROUP);

  for (genvar g = 0; g < PE_GROUPS; g++) begin : g_ch_first
    for (genvar h = g + 1; h < PE_GROUPS; h++) begin : g_ch_second
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        ch_rd_valid && ch_rd_group[g] && ch_rd_group[h]
        |-> (ch_rd_chunk[g] >> ROW_CHUNK_W) == (ch_rd_chunk[h] >> ROW_CHUNK_W));
    end
  end

  // A commit without a fork keeps every path in its slot, and a path only comes
  // from a slot that held one.
  logic [L_MAX-1:0] slot_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_held_q <= '0;
    end else if (seq_dp_start) begin
      slot_held_q <= L_MAX'(1);
    end else if (pm_dp_commit_valid) begin
      slot_held_q <= commit_slot_valid;
    end
  end

  for (genvar q = 0; q < L_MAX; q++) begin : g_commit
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pm_dp_commit_valid && !pm_dp_commit_fork && commit_slot_valid[q]
      |-> commit_src_slot[q] == SLOT_W'(q));
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pm_dp_commit_valid && commit_slot_valid[q] |-> slot_held_q[commit_src_slot[q]]);
  end

  // Copy-on-write: the ghost keeps, per slot and stage, the copy that holds the
  // rows the slot's path wrote or inherited, and whether another path has
  // written that copy since. A read must find its own intact rows.
  localparam int STAGE_W = $clog2(N_MAX_LOG);

  logic [L_MAX-1:0][N_MAX_LOG-1:0][SLOT_W-1:0] owner_q;
  logic [L_MAX-1:0][N_MAX_LOG-1:0] intact_q;
  logic [L_MAX-1:0] written;

  always_comb begin
    written = '0;
    for (int g = 0; g < PE_GROUPS; g++) begin
      if (wr_rows_s1 && wr_valid_s1[g]) begin
        written[wr_slot_s1[g]] = 1'b1;
      end
    end
  end

  // The next ghost is built in variables first, so that no copy reads a slot
  // that an earlier loop iteration has already written.
  logic [L_MAX-1:0][N_MAX_LOG-1:0][SLOT_W-1:0] owner_next;
  logic [L_MAX-1:0][N_MAX_LOG-1:0] intact_next;

  always_comb begin
    owner_next  = owner_q;
    intact_next = intact_q;
    if (pm_dp_commit_valid && pm_dp_commit_fork) begin
      for (int q = 0; q < L_MAX; q++) begin
        if (commit_slot_valid[q]) begin
          owner_next[q]  = owner_q[commit_src_slot[q]];
          intact_next[q] = intact_q[commit_src_slot[q]];
        end
      end
    end
    if (wr_rows_s1) begin
      for (int q = 0; q < L_MAX; q++) begin
        if (written[q]) begin
          owner_next[q][wr_stage_s1[STAGE_W-1:0]]  = SLOT_W'(q);
          intact_next[q][wr_stage_s1[STAGE_W-1:0]] = 1'b1;
        end else if (written[owner_next[q][wr_stage_s1[STAGE_W-1:0]]]) begin
          intact_next[q][wr_stage_s1[STAGE_W-1:0]] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q  <= '0;
      intact_q <= '0;
    end else if (seq_dp_start) begin
      intact_q <= '0;
    end else begin
      owner_q  <= owner_next;
      intact_q <= intact_next;
    end
  end

  for (genvar g = 0; g < PE_GROUPS; g++) begin : g_rows
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rd_rows_s1 && wr_valid_s1[g]
      |-> intact_q[rd_slot_s1[g]][rd_stage_s1[STAGE_W-1:0]]
          && (rd_copy_s1[g] == owner_q[rd_slot_s1[g]][rd_stage_s1[STAGE_W-1:0]]));
  end

  for (genvar q = 0; q < L_MAX; q++) begin : g_owner
    for (genvar s = 1; s < N_MAX_LOG; s++) begin : g_stage
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        intact_q[q][s] |-> ptr_q[q][s] == owner_q[q][s]);
    end
  end

endmodule

bind lmt_llr_ctrl lmt_llr_mem_chk #(
  .RAM_ADDR_W(RAM_ADDR_W),
  .N_MAX_LOG (N_MAX_LOG),
  .CHUNK_W   (CHUNK_W)
) u_lmt_llr_mem_chk (
  .clk(clk),
  .rst_n(rst_n),
  .rd_ram_s0(src_s0 == SRC_RAM),
  .rd_parity_s0(seq_dp_step_stage_s0[0]),
  .rd_valid_s0(seq_dp_grp_valid_s0),
  .rd_bank_s0(rd_bank_s0),
  .rd_addr_s0(rd_addr_s0),
  .wr_ram_s1(dst_s1 == SRC_RAM),
  .wr_parity_s1(wr_stage_s1[0]),
  .wr_valid_s1(seq_dp_grp_valid_s1),
  .wr_upper_s1(wr_upper_s1),
  .wr_bank_s1(wr_bank_s1),
  .wr_addr_s1(wr_addr_s1),
  .ch_rd_valid(ch_rd_valid),
  .ch_rd_group(seq_dp_grp_valid_s1),
  .ch_rd_chunk(seq_dp_grp_chunk_s1),
  .seq_dp_start(seq_dp_start),
  .pm_dp_commit_valid(pm_dp_commit_valid),
  .pm_dp_commit_fork(pm_dp_commit_fork),
  .commit_slot_valid(pm_dp_commit.slot_valid),
  .commit_src_slot(pm_dp_commit.src_slot),
  .wr_rows_s1(dst_s1 != SRC_NONE),
  .wr_stage_s1(wr_stage_s1),
  .wr_slot_s1(seq_dp_grp_slot_s1),
  .rd_rows_s1((src_s1_q == SRC_RAM) || (src_s1_q == SRC_REG)),
  .rd_stage_s1(rd_stage_s1),
  .rd_slot_s1(seq_dp_grp_slot_s1),
  .rd_copy_s1(copy_s1_q),
  .ptr_q(ptr_q)
);
