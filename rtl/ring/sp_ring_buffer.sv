// Ring message slots of one class

module sp_ring_buffer
  import sp_pkg::*;
#(
    parameter int SLOTS = 4
) (
    input logic clk,
    input logic gated_clk,
    input logic rst,

    // Flits of the message being assembled
    input logic  write_header,
    input logic  write_data_low,
    input logic  write_data_high,
    input flit_t write_flit,
    input logic  commit,

    // Oldest complete message
    input  logic       pop,
    output logic       head_valid,
    output msg_hdr_t   head_hdr,
    output line_data_t head_data
);

  localparam int PTR_BITS = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam logic [PTR_BITS-1:0] LAST_SLOT = PTR_BITS'(SLOTS - 1);

  // Header and both data halves are kept in separate arrays because they are
  // written in different cycles, and each array stays under the flow's
  // 4096-bit memory limit.
  msg_hdr_t   header_slots   [SLOTS];
  beat_data_t data_low_slots [SLOTS];
  beat_data_t data_high_slots[SLOTS];

  localparam int COUNT_BITS = $clog2(SLOTS + 1);

  logic [  PTR_BITS-1:0] write_ptr;
  logic [  PTR_BITS-1:0] read_ptr;
  logic [COUNT_BITS-1:0] count;

  // Advance pointers and count
  always_ff @(posedge clk) begin
    if (rst) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (commit) begin
        write_ptr <= (write_ptr == LAST_SLOT) ? '0 : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= (read_ptr == LAST_SLOT) ? '0 : read_ptr + 1'b1;
      end
      if (commit && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !commit) begin
        count <= count - 1'b1;
      end
    end
  end

  // Store flits on the gated clock
  always_ff @(posedge gated_clk) begin
    if (write_header) begin
      header_slots[write_ptr] <= write_flit[HDR_BITS-1:0];
    end
    if (write_data_low) begin
      data_low_slots[write_ptr] <= write_flit;
    end
    if (write_data_high) begin
      data_high_slots[write_ptr] <= write_flit;
    end
  end

  assign head_valid = (count != '0);
  assign head_hdr   = header_slots[read_ptr];
  assign head_data  = {data_high_slots[read_ptr], data_low_slots[read_ptr]};

endmodule
