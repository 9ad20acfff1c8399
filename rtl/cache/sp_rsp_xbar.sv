// Response crossbar

module sp_rsp_xbar
  import sp_pkg::*;
#(
    parameter int NUM_BANKS = FULL_BANKS,
    parameter int BUFFER_LINES = 4
) (
    input logic clk,
    input logic rst,

    sp_bank_rsp_if.crossbar bank_rsp[NUM_BANKS],

    // One line per core per cycle into the return buffers, a cycle after its grant
    input  logic            [NUM_CORES-1:0] take_room,
    output logic            [NUM_CORES-1:0] take_valid,
    output core_fill_kind_e [NUM_CORES-1:0] take_kind,
    output core_txn_t       [NUM_CORES-1:0] take_txn,
    output state_e          [NUM_CORES-1:0] take_state,
    output logic            [NUM_CORES-1:0] take_error,
    output poison_t         [NUM_CORES-1:0] take_poison,
    output line_data_t      [NUM_CORES-1:0] take_data,

    // A line waits in a bank buffer or moves to a return buffer
    output logic busy
);

  localparam int BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;

  // Output buffers, one per bank
  logic            [NUM_BANKS-1:0][NUM_CORES-1:0] holds;
  logic            [NUM_BANKS-1:0]                send_valid;
  core_id_t        [NUM_BANKS-1:0]                send_core;
  core_txn_t       [NUM_BANKS-1:0]                send_txn;
  core_fill_kind_e [NUM_BANKS-1:0]                send_kind;
  state_e          [NUM_BANKS-1:0]                send_state;
  logic            [NUM_BANKS-1:0]                send_error;
  poison_t         [NUM_BANKS-1:0]                send_poison;
  line_data_t      [NUM_BANKS-1:0]                send_data;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_buffer
    sp_rsp_buffer #(
        .SLOTS(BUFFER_LINES)
    ) u_buffer (
        .clk        (clk),
        .rst        (rst),
        .in_valid   (bank_rsp[b].valid),
        .in_ready   (bank_rsp[b].ready),
        .in_core    (bank_rsp[b].core),
        .in_txn     (bank_rsp[b].txn),
        .in_kind    (bank_rsp[b].kind),
        .in_state   (bank_rsp[b].state),
        .in_error   (bank_rsp[b].error),
        .in_poison  (bank_rsp[b].poison),
        .in_data    (bank_rsp[b].data),
        .holds      (holds[b]),
        .send_valid (send_valid[b]),
        .send_core  (send_core[b]),
        .send_txn   (send_txn[b]),
        .send_kind  (send_kind[b]),
        .send_state (send_state[b]),
        .send_error (send_error[b]),
        .send_poison(send_poison[b]),
        .send_data  (send_data[b])
    );
  end

  // Each core with room picks one bank that holds a line for it
  logic [NUM_CORES-1:0][NUM_BANKS-1:0] core_request;
  logic [NUM_CORES-1:0][NUM_BANKS-1:0] core_grant;
  logic [NUM_BANKS-1:0][NUM_CORES-1:0] bank_request;
  logic [NUM_BANKS-1:0][NUM_CORES-1:0] bank_grant;
  logic [NUM_CORES-1:0]                core_accepted;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        core_request[c][b] = holds[b][c] && take_room[c];
      end
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core_arb
    sp_rr_arb #(
        .N(NUM_BANKS)
    ) u_arb (
        .clk    (clk),
        .rst    (rst),
        .request(core_request[c]),
        .accept (core_accepted[c]),
        .grant  (core_grant[c])
    );
  end

  // Each bank sends to one of the cores that picked it
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        bank_request[b][c] = core_grant[c][b];
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank_arb
    sp_rr_arb #(
        .N(NUM_CORES)
    ) u_arb (
        .clk    (clk),
        .rst    (rst),
        .request(bank_request[b]),
        .accept (1'b1),
        .grant  (bank_grant[b])
    );
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      send_valid[b] = |bank_grant[b];
      send_core[b]  = '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (bank_grant[b][c]) begin
          send_core[b] = core_id_t'(c);
        end
      end
    end
  end

  // Steer each bank's line to its core
  logic [NUM_CORES-1:0][BANK_BITS-1:0] grant_bank;
  logic [NUM_CORES-1:0][BANK_BITS-1:0] take_bank;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      core_accepted[c] = 1'b0;
      grant_bank[c] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_grant[b][c]) begin
          core_accepted[c] = 1'b1;
          grant_bank[c] = BANK_BITS'(b);
        end
      end
    end
  end

  // Register the grants and move the lines in the next cycle. The arbitration then ends in a
  // flop, and the return buffers and the snoop hold start from one.
  always_ff @(posedge clk) begin
    if (rst) begin
      take_valid <= '0;
      take_bank  <= '0;
    end else begin
      take_valid <= core_accepted;
      take_bank  <= grant_bank;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      take_kind[c]   = send_kind[take_bank[c]];
      take_txn[c]    = send_txn[take_bank[c]];
      take_state[c]  = send_state[take_bank[c]];
      take_error[c]  = send_error[take_bank[c]];
      take_poison[c] = send_poison[take_bank[c]];
      take_data[c]   = send_data[take_bank[c]];
    end
  end

  // Lines still inside the crossbar
  assign busy = (holds != '0) || (take_valid != '0);

endmodule
