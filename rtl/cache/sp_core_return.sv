// Core port return buffer

module sp_core_return
  import sp_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst,

    // Lines from the response crossbar, each granted a cycle before it arrives
    input  logic            take_valid,
    output logic            take_room,
    input  core_fill_kind_e take_kind,
    input  core_txn_t       take_txn,
    input  state_e          take_state,
    input  logic            take_error,
    input  poison_t         take_poison,
    input  line_data_t      take_data,

    // Error completions made by the port itself
    input  logic      local_request,
    input  logic      local_valid,
    output logic      local_room,
    input  core_txn_t local_txn,

    // Fill channel
    output logic            fill_valid,
    output core_fill_kind_e fill_kind,
    output core_txn_t       fill_txn,
    output logic            fill_beat,
    output state_e          fill_state,
    output logic            fill_error,
    output logic            fill_poison,
    output beat_data_t      fill_data
);

  localparam int PTR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_BITS = $clog2(DEPTH + 1);
  localparam logic [PTR_BITS-1:0] LAST_ENTRY = PTR_BITS'(DEPTH - 1);
  localparam logic [COUNT_BITS-1:0] FULL_COUNT = COUNT_BITS'(DEPTH);
  localparam logic [COUNT_BITS-1:0] LAST_FREE_COUNT = COUNT_BITS'(DEPTH - 1);

  typedef struct packed {
    core_fill_kind_e kind;
    core_txn_t       txn;
    state_e          state;
    logic            error;
    poison_t         poison;
  } fill_info_t;

  fill_info_t                  info      [DEPTH];
  line_data_t                  lines     [DEPTH];
  logic       [  PTR_BITS-1:0] write_ptr;
  logic       [  PTR_BITS-1:0] read_ptr;
  logic       [COUNT_BITS-1:0] count;
  logic                        beat;
  logic                        push;
  logic                        pop;
  fill_info_t                  head;
  logic                        head_data;

  // Count a line granted in the last cycle as already stored, because it arrives in this one
  logic landing_room;

  assign landing_room = take_valid ? (count < LAST_FREE_COUNT) : (count != FULL_COUNT);

  // Local completions go first, and the crossbar is held off while one waits
  assign local_room = (count != FULL_COUNT) && !take_valid;
  assign take_room = landing_room && !local_request;
  assign push = take_valid || local_valid;

  assign head = info[read_ptr];
  assign head_data = (head.kind == CORE_FILL_DATA);
  assign pop = fill_valid && (!head_data || beat);

  always_ff @(posedge clk) begin
    if (rst) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
      beat      <= 1'b0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == LAST_ENTRY) ? '0 : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= (read_ptr == LAST_ENTRY) ? '0 : read_ptr + 1'b1;
      end
      count <= count + COUNT_BITS'(push) - COUNT_BITS'(pop);
      beat  <= fill_valid && head_data && !beat;
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      if (local_valid) begin
        info[write_ptr] <= '{
            kind: CORE_FILL_ERROR,
            txn: local_txn,
            state: STATE_I,
            error: 1'b1,
            poison: '0
        };
      end else begin
        info[write_ptr] <= '{
            kind: take_kind,
            txn: take_txn,
            state: take_state,
            error: take_error,
            poison: take_poison
        };
        lines[write_ptr] <= take_data;
      end
    end
  end

  // Drain one transfer per cycle
  assign fill_valid = (count != '0);
  assign fill_kind = head.kind;
  assign fill_txn = head.txn;
  assign fill_beat = beat;
  assign fill_state = (head.kind == CORE_FILL_DATA || head.kind == CORE_FILL_GRANT) ?
      head.state : STATE_I;
  assign fill_error = head.error;
  assign fill_poison = head_data && head.poison[beat];
  assign fill_data = head_data ? lines[read_ptr][beat*BEAT_BITS+:BEAT_BITS] : '0;

endmodule
