// I/O burst address walk

module sp_io_split
  import sp_pkg::*;
  import sp_io_pkg::*;
#(
    parameter bit WRITE = 1'b0
) (
    input logic clk,
    input logic rst,

    // Address channel
    input  logic      addr_valid,
    input  io_burst_t addr_burst,
    output logic      addr_ready,

    // Current beat
    output logic     beat_valid,
    output io_beat_t beat,
    input  logic     beat_ready
);

  localparam int PAGE_BITS = 12;
  localparam int WRAP_BITS = 9;

  logic                      active;
  logic                      first;
  logic                      open_next;
  /* verilator lint_off UNUSEDSIGNAL */
  io_burst_t                 current;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [  PA_BITS-1:0] addr;
  logic      [          7:0] count;
  io_resp_e                  fail;
  logic      [  PA_BITS-1:0] next_addr;
  logic      [PAGE_BITS-1:0] aligned_low;
  logic      [PAGE_BITS-1:0] step;
  logic      [PAGE_BITS-1:0] incr_low;
  logic      [WRAP_BITS-1:0] wrap_mask;
  logic                      advance;
  logic                      last;
  logic                      next_open;
  io_lanes_t                 width_lanes;
  logic                      burst_valid;
  logic                      burst_ready;
  io_burst_t                 burst;

  // Address queue
  logic                      queue_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  sp_fifo #(
      .DEPTH (2),
      .data_t(io_burst_t)
  ) u_queue (
      .clk      (clk),
      .rst      (rst),
      .in_valid (addr_valid && !rst),
      .in_ready (queue_ready),
      .in_data  (addr_burst),
      .out_valid(burst_valid),
      .out_ready(burst_ready),
      .out_data (burst),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign addr_ready = queue_ready && !rst;

  // Classify a new burst
  function automatic io_resp_e burst_fail(logic [PA_BITS-1:MEM_PA_BITS] high, logic [7:0] len,
                                          logic [2:0] size, logic [1:0] kind);
    logic wrap_length;
    wrap_length = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
    if (high != '0) begin
      return RESP_DECERR;
    end else if ((size > MAX_SIZE) || (kind == BURST_FIXED) || (kind == BURST_RESERVED) ||
                 ((kind == BURST_WRAP) && !wrap_length)) begin
      return RESP_SLVERR;
    end
    return RESP_OKAY;
  endfunction

  // Step to the next beat address
  always_comb begin
    step = PAGE_BITS'(1) << current.size;
    aligned_low = addr[PAGE_BITS-1:0] & ~(step - 1'b1);
    incr_low = aligned_low + step;
    wrap_mask = WRAP_BITS'((({4'd0, current.len} + 12'd1) << current.size) - 12'd1);
    next_addr = addr;
    if (fail != RESP_OKAY) begin
      next_addr = addr;
    end else if (current.burst == BURST_WRAP) begin
      next_addr[WRAP_BITS-1:0] = (addr[WRAP_BITS-1:0] & ~wrap_mask) |
          (incr_low[WRAP_BITS-1:0] & wrap_mask);
    end else if (current.burst == BURST_INCR) begin
      next_addr[PAGE_BITS-1:0] = incr_low;
    end
  end

  // Reads split at a wrap too, so each read operation ascends
  always_comb begin
    next_open = 1'b0;
    if (fail == RESP_OKAY) begin
      next_open = (next_addr[PA_BITS-1:LINE_OFFSET_BITS] != addr[PA_BITS-1:LINE_OFFSET_BITS]);
      if (!WRITE && (next_addr[PAGE_BITS-1:0] < addr[PAGE_BITS-1:0])) begin
        next_open = 1'b1;
      end
    end
  end

  // Byte lanes of the beat
  always_comb begin
    case (current.size)
      3'd0: width_lanes = io_lanes_t'(32'h0000_0001);
      3'd1: width_lanes = io_lanes_t'(32'h0000_0003);
      3'd2: width_lanes = io_lanes_t'(32'h0000_000f);
      3'd3: width_lanes = io_lanes_t'(32'h0000_00ff);
      3'd4: width_lanes = io_lanes_t'(32'h0000_ffff);
      default: width_lanes = '1;
    endcase
  end

  assign last = (count == current.len);
  assign advance = beat_valid && beat_ready;
  assign burst_ready = !rst && (!active || (advance && last));

  always_comb begin
    beat.id = current.id;
    beat.line = addr[PA_BITS-1:LINE_OFFSET_BITS];
    beat.half = addr[LINE_OFFSET_BITS-1];
    beat.lanes = (width_lanes << aligned_low[IO_LANE_BITS-1:0]) &
        ({BEAT_BYTES{1'b1}} << addr[IO_LANE_BITS-1:0]);
    beat.first = first;
    beat.open = first || open_next;
    beat.close = last || next_open;
    beat.last = last;
    beat.fail = fail;
    beat.exclusive = current.lock;
  end

  assign beat_valid = active && !rst;

  // Load a burst or walk to the next beat
  always_ff @(posedge clk) begin
    if (rst) begin
      active <= 1'b0;
      first <= 1'b0;
      open_next <= 1'b0;
      count <= '0;
      fail <= RESP_OKAY;
      addr <= '0;
      current <= '0;
    end else if (burst_valid && burst_ready) begin
      active <= 1'b1;
      first <= 1'b1;
      open_next <= 1'b0;
      count <= '0;
      fail <= burst_fail(burst.addr[PA_BITS-1:MEM_PA_BITS], burst.len, burst.size, burst.burst);
      current <= burst;
      addr <= burst.addr;
      if (burst.burst == BURST_WRAP) begin
        addr <= burst.addr & ~((PA_BITS'(1) << burst.size) - 1'b1);
      end
    end else if (advance) begin
      if (last) begin
        active <= 1'b0;
      end
      first <= 1'b0;
      open_next <= next_open;
      count <= count + 1'b1;
      addr <= next_addr;
    end
  end

endmodule
