// Syndrome columns in decoding order
//
// The column of the bit that is t places from the end of the CRC codeword is
// x^t mod g, so without CRC interleaving we step an LFSR from x^0, eight
// powers a cycle, and write the columns backwards from slot K-1. With the
// interleaver every entry P of its table has the column x^(163-P) mod g for
// any K, so we walk the constant table in order, keep the entries with
// P >= 164-K and write them to consecutive slots. The same LFSR then computes
// the initial syndrome of the 24 leading ones, x^K (x^24 - 1)/(x - 1) mod g.
module lmt_crc_cols
  import lmt_pkg::*;
  import lmt_tables_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic ctor_cols_start,
  input logic [K_W-1:0] ctor_cols_k,
  input lmt_crc_e ctor_cols_crc,
  input logic ctor_cols_ilv,
  output logic cols_ctor_done,
  output logic [CRC_MAX-1:0] cols_ctor_init,

  // column writes, slots distinct modulo eight
  output logic [LANES-1:0] cols_ctor_col_valid,
  output logic [LANES-1:0][K_W-1:0] cols_ctor_col_slot,
  output lmt_crc_col_t [LANES-1:0] cols_ctor_col,

  // payload bit of each interleaved slot, lane l for slot ctor_cols_pay_slot + l
  input logic [K_W-1:0] ctor_cols_pay_slot,
  output logic [LANES-1:0][K_W-1:0] cols_ctor_pay,
  output logic [K_W-1:0] cols_ctor_pay_count
);

  localparam int IL_ADDR_W = $clog2(CRC_IL_WORDS);
  localparam int IL_DEPTH = (CRC_IL_MAX + LANES - 1) / LANES;
  localparam int IL_IDX_W = 8;
  localparam int STEP_W = K_W - 2;

  // job parameters
  logic [K_W-1:0] k_q;
  logic ilv_q;
  logic [CRC_MAX-1:0] poly_q;
  logic [CRC_MAX-1:0] len_mask_q;
  logic [CRC_IDX_W-1:0] top_q;
  logic [CRC_IDX_W:0] len_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_q <= '0;
      ilv_q <= 1'b0;
      poly_q <= '0;
      len_mask_q <= '0;
      top_q <= '0;
      len_q <= '0;
    end else if (ctor_cols_start) begin
      k_q   <= ctor_cols_k;
      ilv_q <= ctor_cols_ilv;
      unique case (ctor_cols_crc)
        CRC_6: begin
          poly_q <= CRC_POLY_6;
          len_mask_q <= CRC_MAX'(24'h00003f);
          top_q <= CRC_IDX_W'(5);
          len_q <= (CRC_IDX_W + 1)'(6);
        end
        CRC_11: begin
          poly_q <= CRC_POLY_11;
          len_mask_q <= CRC_MAX'(24'h0007ff);
          top_q <= CRC_IDX_W'(10);
          len_q <= (CRC_IDX_W + 1)'(11);
        end
        default: begin
          poly_q <= CRC_POLY_24;
          len_mask_q <= CRC_MAX'(24'hffffff);
          top_q <= CRC_IDX_W'(23);
          len_q <= (CRC_IDX_W + 1)'(24);
        end
      endcase
    end
  end

  // LFSR, eight powers of x a cycle
  logic lfsr_active_q;
  logic [CRC_MAX-1:0] lfsr_q;
  logic [STEP_W-1:0] step_q;
  logic [LANES:0][CRC_MAX-1:0] power;
  logic [LANES-1:0][K_W:0] lfsr_t;
  logic lfsr_last;
  logic [CRC_MAX-1:0] init_q;

  always_comb begin
    logic [CRC_MAX-1:0] value;
    value = lfsr_q;
    for (int l = 0; l <= LANES; l++) begin
      power[l] = value;
      value = ((value << 1) & len_mask_q) ^ (value[top_q] ? poly_q : '0);
    end
    for (int l = 0; l < LANES; l++) begin
      lfsr_t[l] = (K_W + 1)'({step_q, 3'(l)});
    end
  end

  // without the interleaver the LFSR runs ceil(K/8) cycles, with it K/8 + 1
  assign lfsr_last = ilv_q ? (step_q == STEP_W'(k_q >> 3))
                           : ((K_W + 1)'({step_q, 3'd0}) + (K_W + 1)'(LANES) >= (K_W + 1)'(k_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_active_q <= 1'b0;
      step_q <= '0;
    end else if (ctor_cols_start) begin
      lfsr_active_q <= 1'b1;
      step_q <= '0;
    end else if (lfsr_active_q) begin
      step_q <= step_q + STEP_W'(1);
      if (lfsr_last) begin
        lfsr_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctor_cols_start) begin
      unique case (ctor_cols_crc)
        CRC_6:   lfsr_q <= ctor_cols_ilv ? CRC_MAX'(24'h00003f) : CRC_MAX'(1);
        CRC_11:  lfsr_q <= ctor_cols_ilv ? CRC_MAX'(24'h0007ff) : CRC_MAX'(1);
        default: lfsr_q <= ctor_cols_ilv ? CRC_MAX'(24'hffffff) : CRC_MAX'(1);
      endcase
    end else if (lfsr_active_q) begin
      lfsr_q <= power[LANES];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= '0;
    end else if (ctor_cols_start) begin
      init_q <= '0;
    end else if (lfsr_active_q && ilv_q && lfsr_last) begin
      init_q <= power[k_q[2:0]];
    end
  end

  assign cols_ctor_init = init_q;

  // interleaver table walk
  logic il_active_q;
  logic [IL_ADDR_W:0] il_issued_q;
  logic il_rd_en;
  logic [CRC_IL_WORD_W-1:0] il_rd_data;
  logic il_valid_q;
  logic [IL_IDX_W-1:0] il_threshold_q;
  logic [K_W-1:0] il_slot_q;
  logic [LANES-1:0] il_keep;
  logic [LANES-1:0][IL_IDX_W-1:0] il_value;
  logic [LANES-1:0][CRC_MAX-1:0] il_column;
  logic [LANES-1:0][K_W-1:0] il_rank;
  logic [K_W-1:0] il_keep_cnt;
  logic il_last;

  assign il_rd_en = il_active_q && (il_issued_q != (IL_ADDR_W + 1)'(CRC_IL_WORDS));

  lmt_rom #(
    .DEPTH  (CRC_IL_WORDS),
    .WIDTH  (CRC_IL_WORD_W),
    .CONTENT(CRC_IL_ROM)
  ) u_il_rom (
    .clk(clk),
    .rd_en(il_rd_en),
    .rd_addr(il_issued_q[IL_ADDR_W-1:0]),
    .rd_data(il_rd_data)
  );

  always_comb begin
    logic [CRC_IL_ENTRY_W-1:0] entry;
    il_keep_cnt = '0;
    for (int l = 0; l < LANES; l++) begin
      entry = il_rd_data[l*CRC_IL_ENTRY_W+:CRC_IL_ENTRY_W];
      il_value[l] = entry[CRC_MAX+:IL_IDX_W];
      il_column[l] = entry[CRC_MAX-1:0];
      il_keep[l] = il_valid_q && entry[CRC_IL_ENTRY_W-1] && (il_value[l] >= il_threshold_q);
      il_rank[l] = il_slot_q + il_keep_cnt;
      il_keep_cnt = il_keep_cnt + K_W'(il_keep[l]);
    end
  end

  assign il_last = il_valid_q && (il_issued_q == (IL_ADDR_W + 1)'(CRC_IL_WORDS)) && !il_rd_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      il_active_q <= 1'b0;
      il_issued_q <= '0;
      il_valid_q <= 1'b0;
      il_threshold_q <= '0;
      il_slot_q <= '0;
    end else if (ctor_cols_start) begin
      il_active_q <= ctor_cols_ilv;
      il_issued_q <= '0;
      il_valid_q <= 1'b0;
      il_threshold_q <= IL_IDX_W'(CRC_IL_MAX) - IL_IDX_W'(ctor_cols_k);
      il_slot_q <= '0;
    end else begin
      il_valid_q <= il_rd_en;
      if (il_rd_en) begin
        il_issued_q <= il_issued_q + (IL_ADDR_W + 1)'(1);
      end
      if (il_valid_q) begin
        il_slot_q <= il_slot_q + il_keep_cnt;
      end
      if (il_last) begin
        il_active_q <= 1'b0;
      end
    end
  end

  assign cols_ctor_pay_count = il_slot_q;

  // column write lanes
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (ilv_q) begin
        cols_ctor_col_valid[l] = il_keep[l];
        cols_ctor_col_slot[l] = il_rank[l];
        cols_ctor_col[l].column = il_column[l];
        cols_ctor_col[l].check = il_value[l] >= IL_IDX_W'(CRC_IL_PAYLOAD);
        cols_ctor_col[l].check_bit = CRC_IDX_W'(IL_IDX_W'(CRC_IL_MAX - 1) - il_value[l]);
      end else begin
        cols_ctor_col_valid[l] = lfsr_active_q && (lfsr_t[l] < (K_W + 1)'(k_q));
        cols_ctor_col_slot[l] = K_W'((K_W + 1)'(k_q) - (K_W + 1)'(1) - lfsr_t[l]);
        cols_ctor_col[l].column = power[l];
        cols_ctor_col[l].check = lfsr_t[l] < (K_W + 1)'(len_q);
        cols_ctor_col[l].check_bit = CRC_IDX_W'(lfsr_t[l]);
      end
    end
  end

  // payload index of each interleaved slot, banked by slot modulo eight
  logic [LANES-1:0][IL_DEPTH-1:0][IL_IDX_W-1:0] pay_q;

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (il_keep[l]) begin
        pay_q[il_rank[l][2:0]][il_rank[l][K_W-1:3]] <= il_value[l] - il_threshold_q;
      end
    end
  end

  // each bank is read once, then the lanes rotate
  logic [LANES-1:0][IL_IDX_W-1:0] pay_bank;

  always_comb begin
    logic [2:0] skew;
    logic [K_W-4:0] row;
    for (int b = 0; b < LANES; b++) begin
      skew = 3'(b) - ctor_cols_pay_slot[2:0];
      row = (K_W - 3)'((ctor_cols_pay_slot + K_W'(skew)) >> 3);
      pay_bank[b] = (row < (K_W - 3)'(IL_DEPTH)) ? pay_q[b][row] : '0;
    end
    for (int l = 0; l < LANES; l++) begin
      cols_ctor_pay[l] = K_W'(pay_bank[3'(ctor_cols_pay_slot[2:0]+3'(l))]);
    end
  end

  // done when both engines have finished
  logic lfsr_done_q;
  logic il_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_done_q <= 1'b0;
      il_done_q   <= 1'b0;
    end else if (ctor_cols_start) begin
      lfsr_done_q <= 1'b0;
      il_done_q   <= !ctor_cols_ilv;
    end else begin
      if (lfsr_active_q && lfsr_last) begin
        lfsr_done_q <= 1'b1;
      end
      if (il_last) begin
        il_done_q <= 1'b1;
      end
    end
  end

  assign cols_ctor_done = lfsr_done_q && il_done_q;

endmodule
