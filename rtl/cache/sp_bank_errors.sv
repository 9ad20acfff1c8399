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

  // Merge every source's report of the cycle into one
  err_report_t merged;

  always_comb begin
    merged = '0;
    for (int s = 0; s < SOURCES; s++) begin
      merged = err_merge(merged, report[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      err <= '0;
    end else begin
      err <= merged;
    end
  end

  assign busy = err.valid;

endmodule
