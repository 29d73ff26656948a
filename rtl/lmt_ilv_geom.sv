// Coded-bit interleaver triangle of one job
//
// We find T, the smallest size with T (T + 1) / 2 >= E, by successive
// approximation one bit a cycle, then the empty rows at the bottom of the
// triangle and the constants of the LLR buffer layout. The result is ready ten
// cycles after start and held until the next start.
module lmt_ilv_geom
  import lmt_pkg::*;
  import lmt_ilv_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic start,
  input logic [E_W-1:0] e_size,

  output logic done,
  output lmt_ilv_geom_t geom
);

  localparam int BIT_W = 3;
  localparam int NULL_ROWS_MAX = 15;

  typedef enum logic [2:0] {
    GEOM_IDLE  = 3'd0,
    GEOM_SIZE  = 3'd1,
    GEOM_NULLS = 3'd2,
    GEOM_ROWS  = 3'd3,
    GEOM_WORDS = 3'd4,
    GEOM_DONE  = 3'd5
  } geom_state_e;

  geom_state_e state_q;
  logic [BIT_W-1:0] bit_q;
  logic [E_W-1:0] e_q;
  logic [ROW_W-1:0] below_q;
  logic [E_W-1:0] nulls_q;
  lmt_ilv_geom_t geom_q;

  function automatic logic [E_W-1:0] triangle(logic [TRI_W-1:0] size);
    logic [2*TRI_W-1:0] product;
    product = (2 * TRI_W)'(size) * ((2 * TRI_W)'(size) + (2 * TRI_W)'(1));
    return E_W'(product >> 1);
  endfunction

  // successive approximation of the largest t with t (t + 1) / 2 < E
  logic [ROW_W-1:0] trial;
  assign trial = below_q | (ROW_W'(1) << bit_q);

  // empty rows: the largest m with m (m + 1) / 2 <= D, at most 15 because D < T
  logic [NULL_ROWS_W-1:0] null_rows;
  always_comb begin
    null_rows = '0;
    for (int rows = 1; rows <= NULL_ROWS_MAX; rows++) begin
      if (triangle(TRI_W'(rows)) <= nulls_q) begin
        null_rows = NULL_ROWS_W'(rows);
      end
    end
  end

  // layout constants from the row and column counts
  logic [WORDS_W-1:0] words;
  logic extra;
  logic [TRI_ADDR_W-1:0] head_base;

  assign words = WORDS_W'((TRI_W'(geom_q.row_last) + TRI_W'(7)) >> 3);
  assign extra = geom_q.row_last[2:0] == 3'd0;
  assign head_base = (TRI_ADDR_W'(geom_q.null_rows) + TRI_ADDR_W'(1)) * TRI_ADDR_W'(words)
      + (extra ? TRI_ADDR_W'(geom_q.col_last) + TRI_ADDR_W'(1) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= GEOM_IDLE;
      bit_q   <= '0;
    end else if (start) begin
      state_q <= GEOM_SIZE;
      bit_q   <= BIT_W'(ROW_W - 1);
    end else begin
      unique case (state_q)
        GEOM_SIZE: begin
          bit_q <= bit_q - 1'b1;
          if (bit_q == '0) begin
            state_q <= GEOM_NULLS;
          end
        end
        GEOM_NULLS: state_q <= GEOM_ROWS;
        GEOM_ROWS: state_q <= GEOM_WORDS;
        GEOM_WORDS: state_q <= GEOM_DONE;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      e_q <= e_size;
      below_q <= '0;
    end else begin
      unique case (state_q)
        GEOM_SIZE: begin
          if (triangle(TRI_W'(trial)) < e_q) begin
            below_q <= trial;
          end
        end
        GEOM_NULLS: begin
          geom_q.t_size <= TRI_W'(below_q) + TRI_W'(1);
          nulls_q <= triangle(TRI_W'(below_q) + TRI_W'(1)) - e_q;
        end
        GEOM_ROWS: begin
          geom_q.null_rows <= null_rows;
          geom_q.row_last  <= ROW_W'(geom_q.t_size - TRI_W'(1) - TRI_W'(null_rows));
          geom_q.col_last  <= ROW_W'(null_rows) - ROW_W'(nulls_q - triangle(TRI_W'(null_rows)));
        end
        GEOM_WORDS: begin
          geom_q.col_words <= words;
          geom_q.col_extra <= extra;
          geom_q.tail_base <= head_base + tail_words(TRI_W'(geom_q.row_last));
          geom_q.first_need <= (NEED_W'(geom_q.col_last) + NEED_W'(1))
              * (NEED_W'(geom_q.row_last) + NEED_W'(1));
          geom_q.second_need_add <= (NEED_W'(geom_q.null_rows) + NEED_W'(1)
              - NEED_W'(geom_q.col_last)) * NEED_W'(geom_q.row_last);
        end
        default: ;
      endcase
    end
  end

  assign done = state_q == GEOM_DONE;
  assign geom = geom_q;

endmodule
