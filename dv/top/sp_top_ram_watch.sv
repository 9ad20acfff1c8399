// RAM access watcher

module sp_top_ram_watch
  import sp_top_ram_watch_pkg::*;
#(
    parameter int DEPTH = 1,
    localparam int ROW_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                clk,
    input logic                read,
    input logic                write,
    input logic [ROW_BITS-1:0] write_row,
    input logic                shutdown
);

  int id;
  bit written[DEPTH];
  int rows;

  initial begin
    id   = watch_register($sformatf("%m"), DEPTH);
    rows = 0;
  end

  // Start a new record of the rows written each time the RAM enters shutdown
  always @(shutdown) begin
    watch_shutdown[id] = shutdown;
    if (shutdown === 1'b1) begin
      foreach (written[i]) written[i] = 1'b0;
      rows = 0;
      watch_rows_written[id] = 0;
      watch_early_reads[id] = 0;
    end
  end

  // Count accesses, and reads made before every row was written
  always @(posedge clk) begin
    if (read === 1'b1 || write === 1'b1) watch_accesses[id]++;
    if (read === 1'b1 && rows < DEPTH) watch_early_reads[id]++;
    if (write === 1'b1 && int'(write_row) < DEPTH && !written[int'(write_row)]) begin
      written[int'(write_row)] = 1'b1;
      rows++;
      watch_rows_written[id] = rows;
    end
  end

endmodule
