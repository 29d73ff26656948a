// Coverage counts from the first release of the top's reset

/* verilator coverage_off */
module lmt_coverage_start (
  input logic rst_n
);

  import "DPI-C" function void lmt_coverage_restart(input string before_reset_file);

  bit reset_seen = 1'b0;
  bit started = 1'b0;
  string before_reset_file;

  always @(negedge rst_n) begin
    reset_seen = 1'b1;
  end

  // Evaluations of the random state before the first reset would count points
  // that no job reaches, so we zero the counters when rst_n first rises. The
  // synchronized reset holds the design two more cycles, so reset arms count.
  always @(posedge rst_n) begin
    if (reset_seen && !started) begin
      if (!$value$plusargs("lmt_coverage_before_reset=%s", before_reset_file)) begin
        before_reset_file = "";
      end
      lmt_coverage_restart(before_reset_file);
      started = 1'b1;
    end
  end

endmodule
/* verilator coverage_on */

bind lmt_reset_sync lmt_coverage_start u_coverage_start (.rst_n(rst_n));
