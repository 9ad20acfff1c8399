// Home tracker line buffer

module sp_home_line_buffer
  import sp_pkg::*;
  import sp_home_pkg::*;
#(
    parameter int TRACKERS = 64
) (
    input logic clk,
    input logic pipe_clk,
    input logic rst,

    // Memory read data, written in its arrival cycle. The layout size uses the low index bits.
    input logic           fill_valid,
    input logic           fill_write,
    /* verilator lint_off UNUSEDSIGNAL */
    input tracker_index_t fill_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input line_data_t     fill_data,

    // Lines of I/O writes at their allocation
    input  logic                 request_valid,
    input  tracker_index_t       request_index,
    input  line_data_t           request_data,
    output logic           [1:0] request_count,

    // Snoop data and merged writebacks
    output logic           response_room,
    input  logic           response_valid,
    input  tracker_index_t response_index,
    input  line_data_t     response_data,

    // Trackers whose line has not reached the RAM yet
    output logic [TRACKERS-1:0] pending,

    input  logic           read_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  tracker_index_t read_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output line_data_t     read_data,

    output logic busy
);

  localparam int INDEX_BITS = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;

  typedef struct packed {
    tracker_index_t index;
    line_data_t     data;
  } line_write_t;

  // Response line register
  logic        response_held;
  line_write_t response_line;
  logic        response_write;

  always_ff @(posedge pipe_clk) begin
    if (rst) begin
      response_held <= 1'b0;
    end else if (response_valid) begin
      response_held <= 1'b1;
    end else if (response_write) begin
      response_held <= 1'b0;
    end
  end

  always_ff @(posedge pipe_clk) begin
    if (response_valid) begin
      response_line.index <= response_index;
      response_line.data  <= response_data;
    end
  end

  assign response_room = !response_held;

  // Request line queue
  line_write_t request_line;
  line_write_t request_head;
  logic        request_head_valid;
  logic        request_write;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        request_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign request_line.index = request_index;
  assign request_line.data  = request_data;

  sp_fifo #(
      .DEPTH (REQUEST_LINES),
      .data_t(line_write_t)
  ) u_requests (
      .clk      (pipe_clk),
      .rst      (rst),
      .in_valid (request_valid),
      .in_ready (request_in_ready),
      .in_data  (request_line),
      .out_valid(request_head_valid),
      .out_ready(request_write),
      .out_data (request_head),
      .count    (request_count)
  );

  // Pick the write: memory data, then the response line, then the oldest request line
  logic                        write_enable;
  logic       [INDEX_BITS-1:0] write_index;
  line_data_t                  write_data;

  assign response_write = response_held && !fill_valid;
  assign request_write  = request_head_valid && !fill_valid && !response_held;

  always_comb begin
    write_enable = 1'b1;
    write_index  = INDEX_BITS'(request_head.index);
    write_data   = request_head.data;
    if (fill_valid) begin
      write_enable = fill_write;
      write_index  = INDEX_BITS'(fill_index);
      write_data   = fill_data;
    end else if (response_held) begin
      write_index = INDEX_BITS'(response_line.index);
      write_data  = response_line.data;
    end else if (!request_head_valid) begin
      write_enable = 1'b0;
    end
  end

  // Mark lines from their push until they are written
  always_ff @(posedge pipe_clk) begin
    if (rst) begin
      pending <= '0;
    end else begin
      for (int i = 0; i < TRACKERS; i++) begin
        if ((request_valid && request_index == TRACKER_BITS'(i)) ||
            (response_valid && response_index == TRACKER_BITS'(i))) begin
          pending[i] <= 1'b1;
        end else if ((request_write && request_head.index == TRACKER_BITS'(i)) ||
                     (response_write && response_line.index == TRACKER_BITS'(i))) begin
          pending[i] <= 1'b0;
        end
      end
    end
  end

  sp_ram_1r1w #(
      .DEPTH(TRACKERS),
      .WIDTH(LINE_BITS)
  ) u_lines (
      .clk     (clk),
      .ren     (read_valid),
      .raddr   (INDEX_BITS'(read_index)),
      .rdata   (read_data),
      .wen     (write_enable),
      .waddr   (write_index),
      .wdata   (write_data),
      .sleep   (1'b0),
      .shutdown(1'b0)
  );

  assign busy = response_held || request_head_valid;

endmodule
