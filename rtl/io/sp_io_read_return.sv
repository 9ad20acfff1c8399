// I/O read data return

module sp_io_read_return
  import sp_pkg::*;
  import sp_io_pkg::*;
(
    input logic clk,
    input logic rst,

    input  io_op_t           [IO_TRACKERS-1:0] ops,
    input  line_data_t       [IO_TRACKERS-1:0] lines,
    input  io_tracker_mask_t                   ordered,
    output io_tracker_mask_t                   return_take,

    output logic [  IO_ID_BITS-1:0] s_axi_rid,
    output logic [IO_DATA_BITS-1:0] s_axi_rdata,
    output logic [             1:0] s_axi_rresp,
    output logic                    s_axi_rlast,
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready
);

  typedef struct packed {
    io_id_t     id;
    beat_data_t data;
    io_resp_e   resp;
    logic       last;
  } read_beat_t;

  io_tracker_mask_t ready;
  io_tracker_mask_t grant;
  io_tracker_t      index;
  // Only some fields of the chosen operation are read
  /* verilator lint_off UNUSEDSIGNAL */
  io_op_t           op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             half;
  logic             op_last_beat;
  logic             push;
  logic             queue_ready;
  logic             queue_valid;
  read_beat_t       beat;
  read_beat_t       head;

  // A read is returned once its line is in and older reads of its ID are gone
  for (genvar t = 0; t < IO_TRACKERS; t++) begin : g_ready
    assign ready[t] = ops[t].valid && !ops[t].write && ops[t].closed &&
        (ops[t].phase == PHASE_DONE) && ordered[t];
  end

  // Stay on one operation until its last beat
  sp_rr_arb #(
      .N(IO_TRACKERS)
  ) u_arb (
      .clk    (clk),
      .rst    (rst),
      .request(ready),
      .accept (push && op_last_beat),
      .grant  (grant)
  );

  always_comb begin
    index = '0;
    for (int t = 0; t < IO_TRACKERS; t++) begin
      if (grant[t]) begin
        index = io_tracker_t'(t);
      end
    end
  end

  // Build the beat
  assign op = ops[index];
  assign half = (op.returned >= op.low_beats);
  assign op_last_beat = (op.returned == op.beats - 1'b1);

  always_comb begin
    beat.id   = op.id;
    beat.data = lines[index][int'(half)*BEAT_BITS+:BEAT_BITS];
    beat.last = op.last && op_last_beat;
    if (op.resp != RESP_OKAY) begin
      beat.resp = op.resp;
    end else if (op.poison[half]) begin
      beat.resp = RESP_SLVERR;
    end else begin
      beat.resp = RESP_OKAY;
    end
  end

  assign push = (ready != '0) && queue_ready && !rst;
  assign return_take = push ? grant : '0;

  // Output queue
  /* verilator lint_off PINCONNECTEMPTY */
  sp_fifo #(
      .DEPTH (2),
      .data_t(read_beat_t)
  ) u_queue (
      .clk      (clk),
      .rst      (rst),
      .in_valid (push),
      .in_ready (queue_ready),
      .in_data  (beat),
      .out_valid(queue_valid),
      .out_ready(s_axi_rready && !rst),
      .out_data (head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign s_axi_rvalid = queue_valid && !rst;
  assign s_axi_rid = head.id;
  assign s_axi_rdata = head.data;
  assign s_axi_rresp = head.resp;
  assign s_axi_rlast = head.last;

endmodule
