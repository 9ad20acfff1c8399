// Core port request queue and classification

module sp_core_request
  import sp_pkg::*;
#(
    parameter int NUM_BANKS = FULL_BANKS,
    parameter size_e SIZE = SIZE_FULL,
    parameter int DEPTH = 4,
    parameter int WB_BEATS = 4
) (
    input logic clk,
    input logic rst,
    input logic active,
    input logic quiesce,

    // Requests from the core
    input  logic       req_valid,
    input  core_op_e   req_op,
    input  core_txn_t  req_txn,
    input  line_addr_t req_addr,
    output logic       req_accept,

    // Writeback beats from the core
    input logic       wb_valid,
    input logic       wb_beat,
    input beat_data_t wb_data,
    input logic       wb_poison,

    // Requests to the banks
    output logic       [NUM_BANKS-1:0] bank_valid,
    input  logic       [NUM_BANKS-1:0] bank_ready,
    output logic       [NUM_BANKS-1:0] bank_wake,
    output core_op_e                   bank_op,
    output core_txn_t                  bank_txn,
    output line_addr_t                 bank_addr,
    output line_data_t                 bank_data,
    output poison_t                    bank_poison,

    // Illegal opcode completed locally
    output logic       local_valid,
    input  logic       local_grant,
    output core_txn_t  local_txn,
    output line_addr_t local_addr,

    // Credit releases
    output logic       req_release,
    output logic [1:0] wb_release
);

  localparam int BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam int WB_LINES = WB_BEATS / BEATS_PER_LINE;
  localparam int WB_PTR_BITS = (WB_LINES > 1) ? $clog2(WB_LINES) : 1;
  localparam int WB_FILLED_BITS = $clog2(WB_LINES + 1);
  localparam int PENDING_BITS = $clog2(DEPTH + 1);
  localparam logic [WB_PTR_BITS-1:0] WB_LAST_LINE = WB_PTR_BITS'(WB_LINES - 1);

  typedef struct packed {
    core_op_e   op;
    core_txn_t  txn;
    line_addr_t addr;
  } request_t;

  function automatic logic bank_op_legal(core_op_e op);
    case (op)
      CORE_RD_SHARED, CORE_RD_UNIQUE, CORE_UPGRADE, CORE_WB_DIRTY, CORE_EVICT_CLEAN:
      bank_op_legal = 1'b1;
      default: bank_op_legal = 1'b0;
    endcase
  endfunction

  function automatic logic [BANK_BITS-1:0] bank_index(line_addr_t addr);
    return BANK_BITS'(bank_of(addr, SIZE));
  endfunction

  // Request queue
  request_t in_request;
  request_t head;
  logic     head_valid;
  logic     pop;
  logic     push;
  logic     queue_in_ready;

  assign push = req_valid && active && queue_in_ready;
  assign req_accept = push;
  assign in_request = '{op: req_op, txn: req_txn, addr: req_addr};

  // The queue is sized to the request credits, so its count is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  sp_fifo #(
      .DEPTH (DEPTH),
      .data_t(request_t)
  ) u_queue (
      .clk      (clk),
      .rst      (rst),
      .in_valid (push),
      .in_ready (queue_in_ready),
      .in_data  (in_request),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Writeback lines, filled beat by beat in request order
  line_data_t                      wb_lines      [WB_LINES];
  poison_t                         wb_poisons    [WB_LINES];
  logic       [   WB_PTR_BITS-1:0] wb_write_line;
  logic       [   WB_PTR_BITS-1:0] wb_read_line;
  logic       [WB_FILLED_BITS-1:0] wb_complete;
  logic                            wb_line_done;
  logic                            wb_line_taken;

  assign wb_line_done = wb_valid && active && wb_beat;

  always_ff @(posedge clk) begin
    if (rst) begin
      wb_write_line <= '0;
      wb_read_line  <= '0;
      wb_complete   <= '0;
    end else begin
      if (wb_line_done) begin
        wb_write_line <= (wb_write_line == WB_LAST_LINE) ? '0 : wb_write_line + 1'b1;
      end
      if (wb_line_taken) begin
        wb_read_line <= (wb_read_line == WB_LAST_LINE) ? '0 : wb_read_line + 1'b1;
      end
      wb_complete <= wb_complete + WB_FILLED_BITS'(wb_line_done) - WB_FILLED_BITS'(wb_line_taken);
    end
  end

  always_ff @(posedge clk) begin
    if (wb_valid && active) begin
      wb_lines[wb_write_line][wb_beat*BEAT_BITS+:BEAT_BITS] <= wb_data;
      wb_poisons[wb_write_line][wb_beat] <= wb_poison;
    end
  end

  // Classify the head
  logic                 forward_enable;
  logic                 head_legal;
  logic                 head_wb;
  logic                 head_ready;
  logic [BANK_BITS-1:0] head_bank;

  // Quiesce stops new offers, and a request already offered stays until taken
  logic                 offer_waiting;

  always_ff @(posedge clk) begin
    if (rst) begin
      offer_waiting <= 1'b0;
    end else begin
      offer_waiting <= (bank_valid & ~bank_ready) != '0;
    end
  end

  assign forward_enable = head_valid && (!quiesce || offer_waiting);
  assign head_legal = bank_op_legal(head.op);
  assign head_wb = (head.op == CORE_WB_DIRTY);
  assign head_ready = !head_wb || (wb_complete != '0);
  assign head_bank = bank_index(head.addr);

  always_comb begin
    bank_valid = '0;
    if (forward_enable && head_legal && head_ready) begin
      bank_valid[head_bank] = 1'b1;
    end
  end

  assign bank_op = head.op;
  assign bank_txn = head.txn;
  assign bank_addr = head.addr;
  assign bank_data = wb_lines[wb_read_line];
  assign bank_poison = wb_poisons[wb_read_line];

  assign local_valid = forward_enable && !head_legal;
  assign local_txn = head.txn;
  assign local_addr = head.addr;

  assign pop = (|(bank_valid & bank_ready)) || (local_valid && local_grant);
  assign wb_line_taken = pop && head_legal && head_wb;

  assign req_release = pop;
  assign wb_release = wb_line_taken ? 2'(BEATS_PER_LINE) : 2'd0;

  // Keep each bank awake from acceptance until its last waiting request leaves
  logic [NUM_BANKS-1:0][PENDING_BITS-1:0] pending;
  logic [NUM_BANKS-1:0]                   arriving;

  always_comb begin
    arriving = '0;
    if (push && bank_op_legal(req_op)) begin
      arriving[bank_index(req_addr)] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        pending[b] <= pending[b] + PENDING_BITS'(arriving[b]) -
            PENDING_BITS'(bank_valid[b] && bank_ready[b]);
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_wake[b] = arriving[b] || (pending[b] != '0);
    end
  end

endmodule
