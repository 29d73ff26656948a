// Path LLR datapath, BITS bits of every LLR
//
// The path LLR memory's data moves bit for bit, so we cut it into slices that
// each carry the same bits of every LLR. A slice holds those bits of the
// register stages, picks the PE operands from the channel rows, the bank words
// or the register stages, and builds the bank write data. Every select comes
// from lmt_llr_ctrl and is the same for all slices.
module lmt_llr_slice
  import lmt_pkg::*;
#(
  parameter int BITS = 2,
  localparam int ROW_CHUNK_W = $clog2(CH_ROW_LLRS / PE_PER_GROUP),
  localparam int REG_STAGE_MAX = 4,
  localparam int REG_CHUNKS = (1 << REG_STAGE_MAX) / PE_PER_GROUP,
  localparam int REG_LLRS = 30,
  localparam int WORD_LLRS = 2 * PE_PER_GROUP
) (
  input logic clk,

  // operand selects at execute
  input lmt_llr_src_e src_s1_q,
  input logic [N_LOG_W-1:0] seq_dp_step_stage_s1,
  input logic rd_parity_s1_q,
  input logic [PE_GROUPS-1:0][SLOT_W-1:0] rd_bank_s1_q,
  input logic [PE_GROUPS-1:0][SLOT_W-1:0] copy_s1_q,
  input logic [PE_GROUPS-1:0][ROW_CHUNK_W-1:0] ch_index_a,
  input logic [PE_GROUPS-1:0][ROW_CHUNK_W-1:0] ch_index_b,

  // operand sources
  input logic [CH_ROW_LLRS-1:0][BITS-1:0] ch_row_a,
  input logic [CH_ROW_LLRS-1:0][BITS-1:0] ch_row_b,
  input logic [1:0][PE_GROUPS-1:0][WORD_LLRS-1:0][BITS-1:0] ram_rdata,

  // PE operands and results
  output logic [PE_NUM-1:0][BITS-1:0] mem_pe_llr_a,
  output logic [PE_NUM-1:0][BITS-1:0] mem_pe_llr_b,
  input  logic [PE_NUM-1:0][BITS-1:0] pe_dp_llr,

  // register stage writes
  input logic [N_LOG_W-1:0] wr_stage_s1,
  input logic [L_MAX-1:0][REG_CHUNKS-1:0][PE_GROUPS-1:0] reg_wr_pick,

  // bank write data by parity, bank and half word
  input logic [1:0][PE_GROUPS-1:0][1:0][PE_GROUPS-1:0] ram_wr_pick,
  output logic [1:0][PE_GROUPS-1:0][WORD_LLRS-1:0][BITS-1:0] ram_wdata
);

  // offset of a register stage within a slot, stages 1 to 4
  function automatic int reg_offset(input int stage);
    return (1 << stage) - 2;
  endfunction

  logic [L_MAX-1:0][REG_LLRS-1:0][BITS-1:0] reg_q;

  // operand select
  logic [WORD_LLRS-1:0][BITS-1:0] ram_word;
  logic [REG_LLRS-1:0][BITS-1:0] reg_slot;

  // Register stages are read by slot first and then by a constant offset per stage.
  always_comb begin
    mem_pe_llr_a = '0;
    mem_pe_llr_b = '0;
    ram_word = '0;
    reg_slot = '0;
    for (int g = 0; g < PE_GROUPS; g++) begin
      ram_word = ram_rdata[rd_parity_s1_q][rd_bank_s1_q[g]];
      reg_slot = reg_q[copy_s1_q[g]];
      for (int l = 0; l < PE_PER_GROUP; l++) begin
        case (src_s1_q)
          SRC_CHANNEL: begin
            mem_pe_llr_a[g*PE_PER_GROUP+l] = ch_row_a[ch_index_a[g]*PE_PER_GROUP+l];
            mem_pe_llr_b[g*PE_PER_GROUP+l] = ch_row_b[ch_index_b[g]*PE_PER_GROUP+l];
          end
          SRC_RAM: begin
            mem_pe_llr_a[g*PE_PER_GROUP+l] = ram_word[l];
            mem_pe_llr_b[g*PE_PER_GROUP+l] = ram_word[PE_PER_GROUP+l];
          end
          SRC_REG: begin
            for (int s = 1; s <= REG_STAGE_MAX; s++) begin
              if ((seq_dp_step_stage_s1 == N_LOG_W'(s)) && (l < (1 << (s - 1)))) begin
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

  // bank write data, one group at most per half word
  always_comb begin
    ram_wdata = '0;
    for (int p = 0; p < 2; p++) begin
      for (int b = 0; b < PE_GROUPS; b++) begin
        for (int h = 0; h < 2; h++) begin
          for (int g = 0; g < PE_GROUPS; g++) begin
            for (int l = 0; l < PE_PER_GROUP; l++) begin
              ram_wdata[p][b][h*PE_PER_GROUP+l] |=
                  pe_dp_llr[g*PE_PER_GROUP+l] & {BITS{ram_wr_pick[p][b][h][g]}};
            end
          end
        end
      end
    end
  end

  // Register stages, written by the slot's own groups. Each LLR takes the lane
  // of its position from the one group that writes its slot and chunk, rather
  // than a write at a computed offset, so a flip-flop sees eight writers, not 64.
  logic [L_MAX-1:0][REG_CHUNKS-1:0][PE_PER_GROUP-1:0][BITS-1:0] reg_wr_data;
  logic [L_MAX-1:0][REG_CHUNKS-1:0] reg_wr_any;

  always_comb begin
    reg_wr_data = '0;
    reg_wr_any  = '0;
    for (int q = 0; q < L_MAX; q++) begin
      for (int c = 0; c < REG_CHUNKS; c++) begin
        reg_wr_any[q][c] = |reg_wr_pick[q][c];
        for (int g = 0; g < PE_GROUPS; g++) begin
          for (int l = 0; l < PE_PER_GROUP; l++) begin
            reg_wr_data[q][c][l] |= pe_dp_llr[g*PE_PER_GROUP+l] & {BITS{reg_wr_pick[q][c][g]}};
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < L_MAX; q++) begin
      for (int s = 1; s <= REG_STAGE_MAX; s++) begin
        for (int i = 0; i < (1 << s); i++) begin
          if ((wr_stage_s1 == N_LOG_W'(s)) && reg_wr_any[q][i/PE_PER_GROUP]) begin
            reg_q[q][reg_offset(s)+i] <= reg_wr_data[q][i/PE_PER_GROUP][i%PE_PER_GROUP];
          end
        end
      end
    end
  end

endmodule
