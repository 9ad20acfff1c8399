// First-error log

module sp_regs_log
  import sp_pkg::*;
  import sp_regs_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic clear_valid,
    input logic clear_overflow,

    // A report to log, any report of the class, and more than one of them
    input logic       event_valid,
    input logic       event_seen,
    input logic       event_multiple,
    input err_kind_e  event_kind,
    input source_t    event_source,
    input line_addr_t event_addr,

    output err_log_t log
);

  logic valid_kept;
  logic overflow_kept;

  // Apply the register write before the new report
  assign valid_kept    = log.valid && !clear_valid;
  assign overflow_kept = log.overflow && !clear_overflow;

  always_ff @(posedge clk) begin
    if (rst) begin
      log.valid    <= 1'b0;
      log.overflow <= 1'b0;
    end else if (event_valid && !valid_kept) begin
      log.valid    <= 1'b1;
      log.overflow <= overflow_kept || event_multiple;
    end else begin
      log.valid    <= valid_kept;
      log.overflow <= overflow_kept || (valid_kept && event_seen);
    end
  end

  // Fill the contents only when the log takes a report
  always_ff @(posedge clk) begin
    if (rst) begin
      log.kind   <= ERR_NONE;
      log.source <= '0;
      log.addr   <= '0;
    end else if (event_valid && !valid_kept) begin
      log.kind   <= event_kind;
      log.source <= event_source;
      log.addr   <= event_addr;
    end
  end

endmodule
