// Cache bank error reports

module sp_bank_errors
  import sp_pkg::*;
#(
    parameter int SOURCES = 3
) (
    input logic clk,
    input logic rst,

    input  err_report_t [SOURCES-1:0] report,
    output err_report_t               err,
    output logic                      busy
);

  // Register every source's report
  // The reports come from the end of long decision paths, so the log is written a cycle later
  // rather than merging them in the cycle they are raised.
  err_report_t [SOURCES-1:0] held;

  always_ff @(posedge clk) begin
    if (rst) begin
      held <= '0;
    end else begin
      held <= report;
    end
  end

  // Merge the held reports of one cycle
  err_report_t merged;

  always_comb begin
    merged = '0;
    for (int s = 0; s < SOURCES; s++) begin
      merged = err_merge(merged, held[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      err <= '0;
    end else begin
      err <= merged;
    end
  end

  // Hold the bank clock open while a report is on its way
  always_comb begin
    busy = err.valid;
    for (int s = 0; s < SOURCES; s++) begin
      busy = busy || held[s].valid;
    end
  end

endmodule
