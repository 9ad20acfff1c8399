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

  // One held report per source, sent lowest source first. A report that
  // finds its source's slot still full is dropped.
  err_report_t [SOURCES-1:0] held;
  logic        [SOURCES-1:0] sent;

  always_comb begin
    err  = '0;
    sent = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (held[s].valid) begin
        err  = held[s];
        sent = SOURCES'(1) << s;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      held <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        if (report[s].valid && (!held[s].valid || sent[s])) begin
          held[s] <= report[s];
        end else if (sent[s]) begin
          held[s].valid <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    busy = 1'b0;
    for (int s = 0; s < SOURCES; s++) begin
      busy = busy || held[s].valid;
    end
  end

endmodule
