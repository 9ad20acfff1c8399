// Ring message slots of one class

module sp_ring_buffer
  import sp_pkg::*;
#(
    parameter int SLOTS = 4
) (
    input logic clk,
    input logic gated_clk,
    input logic rst,

    // Whole message committed this cycle
    input logic       commit,
    input msg_hdr_t   commit_hdr,
    input line_data_t commit_data,

    // Last committed message, held by the input in the cycle after its commit
    input msg_hdr_t   staged_hdr,
    input line_data_t staged_data,

    // Oldest complete message
    input  logic       pop,
    output logic       head_valid,
    output msg_hdr_t   head_hdr,
    output line_data_t head_data
);

  localparam int PTR_BITS = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int COUNT_BITS = $clog2(SLOTS + 1);
  localparam logic [PTR_BITS-1:0] LAST_SLOT = PTR_BITS'(SLOTS - 1);
  localparam logic [COUNT_BITS-1:0] ONE_MESSAGE = COUNT_BITS'(1);

  typedef struct packed {
    msg_hdr_t   hdr;
    line_data_t data;
  } message_t;

  localparam int MESSAGE_BITS = $bits(message_t);

  logic [  PTR_BITS-1:0] write_ptr;
  logic [  PTR_BITS-1:0] read_ptr;
  logic [  PTR_BITS-1:0] next_read_ptr;
  logic [COUNT_BITS-1:0] count;
  logic                  head_staged;

  assign next_read_ptr = (read_ptr == LAST_SLOT) ? '0 : read_ptr + 1'b1;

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
        read_ptr <= next_read_ptr;
      end
      if (commit && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !commit) begin
        count <= count - 1'b1;
      end
    end
  end

  // A message that becomes the head in the cycle after its commit cannot be read back from the
  // slots in time, so the head is taken from the input's copy for that one cycle and read from
  // the slots in that same cycle.
  logic commit_to_head;

  assign commit_to_head = commit && ((count == '0) || ((count == ONE_MESSAGE) && pop));

  always_ff @(posedge clk) begin
    if (rst) begin
      head_staged <= 1'b0;
    end else begin
      head_staged <= commit_to_head;
    end
  end

  // Read the next head into the slot output
  logic                        read_enable;
  logic     [    PTR_BITS-1:0] read_address;
  message_t                    write_message;
  message_t                    read_message;
  logic     [MESSAGE_BITS-1:0] read_bits;

  assign read_enable   = head_staged ? !pop : (pop && (count > ONE_MESSAGE));
  assign read_address  = head_staged ? read_ptr : next_read_ptr;
  assign write_message = '{hdr: commit_hdr, data: commit_data};

  sp_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(MESSAGE_BITS)
  ) u_slots (
      .clk     (gated_clk),
      .ren     (read_enable),
      .raddr   (read_address),
      .rdata   (read_bits),
      .wen     (commit),
      .waddr   (write_ptr),
      .wdata   (write_message),
      .sleep   (1'b0),
      .shutdown(1'b0)
  );

  assign read_message = read_bits;
  assign head_valid   = (count != '0);
  assign head_hdr     = head_staged ? staged_hdr : read_message.hdr;
  assign head_data    = head_staged ? staged_data : read_message.data;

endmodule
