// Sorting network for one child list
//
// Batcher's odd-even merge sort orders eight children by their total key in
// six compare-exchange levels, followed by the output register. Invalid
// children share one key, so they end up last in an arbitrary order.
module lmt_child_sort
  import lmt_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic in_valid,
  input lmt_child_t [L_MAX-1:0] in_child,

  output logic out_valid,
  output lmt_child_t [L_MAX-1:0] out_child
);

  typedef lmt_child_t [L_MAX-1:0] child_list_t;

  function automatic child_list_t exchange(input child_list_t list, input int low, input int high);
    child_list_t result;
    result = list;
    if (child_key(list[high]) < child_key(list[low])) begin
      result[low]  = list[high];
      result[high] = list[low];
    end
    return result;
  endfunction

  child_list_t sorted;

  always_comb begin
    sorted = in_child;

    // sort pairs
    sorted = exchange(sorted, 0, 1);
    sorted = exchange(sorted, 2, 3);
    sorted = exchange(sorted, 4, 5);
    sorted = exchange(sorted, 6, 7);

    // merge pairs into fours
    sorted = exchange(sorted, 0, 2);
    sorted = exchange(sorted, 1, 3);
    sorted = exchange(sorted, 4, 6);
    sorted = exchange(sorted, 5, 7);
    sorted = exchange(sorted, 1, 2);
    sorted = exchange(sorted, 5, 6);

    // merge fours into eight
    sorted = exchange(sorted, 0, 4);
    sorted = exchange(sorted, 1, 5);
    sorted = exchange(sorted, 2, 6);
    sorted = exchange(sorted, 3, 7);
    sorted = exchange(sorted, 2, 4);
    sorted = exchange(sorted, 3, 5);
    sorted = exchange(sorted, 1, 2);
    sorted = exchange(sorted, 3, 4);
    sorted = exchange(sorted, 5, 6);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_child <= sorted;
    end
  end

endmodule
