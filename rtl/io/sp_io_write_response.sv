// I/O write response

module sp_io_write_response
  import sp_pkg::*;
  import sp_io_pkg::*;
(
    input logic clk,
    input logic rst,

    input  io_op_t           [IO_TRACKERS-1:0] ops,
    input  io_tracker_mask_t                   ordered,
    output io_tracker_mask_t                   retire,

    output logic [IO_ID_BITS-1:0] s_axi_bid,
    output logic [           1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready
);

  localparam int IDS = 1 << IO_ID_BITS;

  typedef struct packed {
    io_id_t   id;
    io_resp_e resp;
  } write_answer_t;

  io_tracker_mask_t           ready;
  io_tracker_mask_t           grant;
  io_tracker_t                index;
  // Only some fields of the chosen operation are read
  /* verilator lint_off UNUSEDSIGNAL */
  io_op_t                     op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       queue_ready;
  logic                       queue_valid;
  logic                       take;
  logic                       push;
  io_resp_e                   burst_resp;
  io_resp_e         [IDS-1:0] pending;
  write_answer_t              answer;
  write_answer_t              head;

  // A write retires once answered and older writes of its ID are gone
  for (genvar t = 0; t < IO_TRACKERS; t++) begin : g_ready
    assign ready[t] = ops[t].valid && ops[t].write && (ops[t].phase == PHASE_DONE) &&
        ordered[t] && (queue_ready || !ops[t].last);
  end

  sp_rr_arb #(
      .N(IO_TRACKERS)
  ) u_arb (
      .clk    (clk),
      .rst    (rst),
      .request(ready),
      .accept (take),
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

  assign op = ops[index];
  assign take = (ready != '0) && !rst;
  assign push = take && op.last;
  assign retire = take ? grant : '0;

  // The burst answer is the worst of its lines, and the codes rise with severity
  assign burst_resp = (op.resp > pending[op.id]) ? op.resp : pending[op.id];
  assign answer = '{id: op.id, resp: burst_resp};

  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= '{default: RESP_OKAY};
    end else if (take) begin
      pending[op.id] <= op.last ? RESP_OKAY : burst_resp;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  sp_fifo #(
      .DEPTH (2),
      .data_t(write_answer_t)
  ) u_queue (
      .clk      (clk),
      .rst      (rst),
      .in_valid (push),
      .in_ready (queue_ready),
      .in_data  (answer),
      .out_valid(queue_valid),
      .out_ready(s_axi_bready && !rst),
      .out_data (head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign s_axi_bvalid = queue_valid && !rst;
  assign s_axi_bid = head.id;
  assign s_axi_bresp = head.resp;

endmodule
