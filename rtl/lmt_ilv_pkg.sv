// Triangle of the uplink coded-bit interleaver and its LLR buffer layout
package lmt_ilv_pkg;

  localparam int TRI_W = 8;
  localparam int ROW_W = 7;
  localparam int COL_W = 8;
  localparam int NULL_ROWS_W = 4;
  localparam int WORDS_W = 5;
  localparam int TRI_ADDR_W = 11;
  localparam int NEED_W = 14;

  // Rows row_last + 1 .. T - 1 are empty and row row_last ends at column
  // col_last. Column c then holds min(T - c, row_last + (c <= col_last)) LLRs in
  // rows 0 upward, and its LLR in row r sits in bank (r + c) mod 8 at address
  // base(c) + r / 8.
  typedef struct packed {
    logic [TRI_W-1:0] t_size;
    logic [ROW_W-1:0] row_last;
    logic [ROW_W-1:0] col_last;
    logic [NULL_ROWS_W-1:0] null_rows;
    logic [WORDS_W-1:0] col_words;
    logic col_extra;
    logic [TRI_ADDR_W-1:0] tail_base;
    logic [NEED_W-1:0] first_need;
    logic [NEED_W-1:0] second_need_add;
  } lmt_ilv_geom_t;

  // LLRs in column col
  function automatic logic [TRI_W-1:0] column_len(
      logic [TRI_W-1:0] t_size, logic [ROW_W-1:0] row_last, logic [ROW_W-1:0] col_last,
      logic [COL_W-1:0] col);
    logic [TRI_W-1:0] left;
    logic [TRI_W-1:0] cap;
    if (col >= COL_W'(t_size)) begin
      return '0;
    end
    left = t_size - TRI_W'(col);
    cap  = TRI_W'(row_last) + TRI_W'(col <= COL_W'(col_last));
    return (left < cap) ? left : cap;
  endfunction

  // words of columns 1, 2 .. len LLRs long, sum of ceil(l / 8)
  function automatic logic [TRI_ADDR_W-1:0] tail_words(logic [TRI_W-1:0] len);
    logic [4:0] quot;
    logic [6:0] step;
    quot = len[7:3];
    step = {quot, 2'b00} + 7'(len[2:0]);
    return (TRI_ADDR_W'(quot) + TRI_ADDR_W'(1)) * TRI_ADDR_W'(step);
  endfunction

  // Columns up to null_rows + 1 are row_last or row_last + 1 long; the ones
  // after it shrink by one each, so their words are a difference of tail sums.
  function automatic logic [TRI_ADDR_W-1:0] column_base(lmt_ilv_geom_t geom, logic [COL_W-1:0] col);
    logic [WORDS_W-1:0] head_col;
    logic [WORDS_W-1:0] extra;
    logic unused_need;
    unused_need = ^{geom.row_last, geom.first_need, geom.second_need_add};
    if (col <= COL_W'(geom.null_rows) + COL_W'(1)) begin
      head_col = WORDS_W'(col);
      extra = (col <= COL_W'(geom.col_last)) ? head_col : WORDS_W'(geom.col_last) + WORDS_W'(1);
      return TRI_ADDR_W'(head_col) * TRI_ADDR_W'(geom.col_words)
          + (geom.col_extra ? TRI_ADDR_W'(extra) : '0);
    end
    return geom.tail_base - tail_words(geom.t_size - TRI_W'(col));
  endfunction

endpackage
