// Index of the smallest valid key, lower index on equal keys
module lmt_crc_min_tree #(
  parameter  int ENTRIES = 8,
  parameter  int KEY_W   = 13,
  localparam int INDEX_W = $clog2(ENTRIES)
) (
  input  logic [ENTRIES-1:0]            entry_valid,
  input  logic [ENTRIES-1:0][KEY_W-1:0] entry_key,
  output logic                          min_valid,
  output logic [INDEX_W-1:0]            min_index
);

  localparam int LEVELS = INDEX_W;

  logic [LEVELS:0][ENTRIES-1:0] node_valid;
  logic [LEVELS:0][ENTRIES-1:0][KEY_W-1:0] node_key;
  logic [LEVELS:0][ENTRIES-1:0][INDEX_W-1:0] node_index;

  // leaves
  always_comb begin
    node_valid = '0;
    node_key   = '0;
    node_index = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      node_valid[0][entry] = entry_valid[entry];
      node_key[0][entry]   = entry_key[entry];
      node_index[0][entry] = INDEX_W'(entry);
    end

    // pairwise levels; the right node wins only when strictly smaller
    for (int level = 1; level <= LEVELS; level++) begin
      for (int node = 0; node < (ENTRIES >> level); node++) begin
        logic take_right;
        take_right = node_valid[level-1][2*node+1]
            && (!node_valid[level-1][2*node]
                || node_key[level-1][2*node+1] < node_key[level-1][2*node]);
        node_valid[level][node] = node_valid[level-1][2*node] || node_valid[level-1][2*node+1];
        node_key[level][node] = take_right ? node_key[level-1][2*node+1] : node_key[level-1][2*node];
        node_index[level][node] = take_right ? node_index[level-1][2*node+1]
                                             : node_index[level-1][2*node];
      end
    end
  end

  assign min_valid = node_valid[LEVELS][0];
  assign min_index = node_index[LEVELS][0];

endmodule
