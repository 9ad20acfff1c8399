// Synchronous FIFO

module sp_fifo #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8,
    parameter type data_t = logic [WIDTH-1:0],
    localparam int COUNT_BITS = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  data_t                  in_data,
    output logic                   out_valid,
    input  logic                   out_ready,
    output data_t                  out_data,
    output logic  [COUNT_BITS-1:0] count
);

  localparam int PTR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_BITS-1:0] LAST_ENTRY = PTR_BITS'(DEPTH - 1);
  localparam logic [COUNT_BITS-1:0] FULL_COUNT = COUNT_BITS'(DEPTH);

  data_t                  entries    [DEPTH];
  logic  [  PTR_BITS-1:0] write_ptr;
  logic  [  PTR_BITS-1:0] read_ptr;
  logic  [COUNT_BITS-1:0] count_next;
  logic                   push;
  logic                   pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_comb begin
    count_next = count;
    if (push && !pop) begin
      count_next = count + 1'b1;
    end else if (pop && !push) begin
      count_next = count - 1'b1;
    end
  end

  // Pointers, count and registered flags
  always_ff @(posedge clk) begin
    if (rst) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
      in_ready  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == LAST_ENTRY) ? '0 : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= (read_ptr == LAST_ENTRY) ? '0 : read_ptr + 1'b1;
      end
      count     <= count_next;
      in_ready  <= (count_next != FULL_COUNT);
      out_valid <= (count_next != '0);
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_ptr] <= in_data;
    end
  end

  assign out_data = entries[read_ptr];

endmodule
