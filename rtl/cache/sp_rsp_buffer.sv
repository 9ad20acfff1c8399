// Bank output buffer

module sp_rsp_buffer
  import sp_pkg::*;
#(
    parameter int SLOTS = 4
) (
    input logic clk,
    input logic rst,

    // Finished lines from the bank
    input  logic            in_valid,
    output logic            in_ready,
    input  core_id_t        in_core,
    input  core_txn_t       in_txn,
    input  core_fill_kind_e in_kind,
    input  state_e          in_state,
    input  logic            in_error,
    input  poison_t         in_poison,
    input  line_data_t      in_data,

    // Cores this buffer holds lines for
    output logic [NUM_CORES-1:0] holds,

    // Pick the oldest line held for one core, which is sent in the next cycle
    input  logic            send_valid,
    input  core_id_t        send_core,
    output core_txn_t       send_txn,
    output core_fill_kind_e send_kind,
    output state_e          send_state,
    output logic            send_error,
    output poison_t         send_poison,
    output line_data_t      send_data
);

  typedef struct packed {
    core_id_t        core;
    core_txn_t       txn;
    core_fill_kind_e kind;
    state_e          state;
    logic            error;
    poison_t         poison;
  } line_info_t;

  logic       [SLOTS-1:0]            busy;
  logic       [SLOTS-1:0][SLOTS-1:0] older;
  line_info_t                        info       [SLOTS];
  line_data_t                        lines      [SLOTS];

  // Write into the lowest free slot
  logic       [SLOTS-1:0]            free_slots;
  logic       [SLOTS-1:0]            write_slot;
  logic                              write;

  assign free_slots = ~busy;
  assign in_ready = |free_slots;
  assign write = in_valid && in_ready;
  assign write_slot = write ? (free_slots & (~free_slots + 1'b1)) : '0;

  // Oldest slot for each core
  logic [NUM_CORES-1:0][SLOTS-1:0] for_core;
  logic [NUM_CORES-1:0][SLOTS-1:0] oldest;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int s = 0; s < SLOTS; s++) begin
        for_core[c][s] = busy[s] && (info[s].core == core_id_t'(c));
      end
      for (int j = 0; j < SLOTS; j++) begin
        logic blocked;
        blocked = 1'b0;
        for (int i = 0; i < SLOTS; i++) begin
          if (i != j && for_core[c][i] && older[i][j]) begin
            blocked = 1'b1;
          end
        end
        oldest[c][j] = for_core[c][j] && !blocked;
      end
      holds[c] = |for_core[c];
    end
  end

  logic [SLOTS-1:0] send_slot;
  logic [SLOTS-1:0] sent_slot;

  assign send_slot = send_valid ? oldest[send_core] : '0;

  // Free the picked slot at once and read it out in the next cycle. A new line can be written
  // into it in that cycle, because the write only lands at the end of the cycle.
  always_ff @(posedge clk) begin
    if (rst) begin
      sent_slot <= '0;
    end else begin
      sent_slot <= send_slot;
    end
  end

  // Slot state and age, where slot i is older than slot j when older[i][j] is set
  always_ff @(posedge clk) begin
    if (rst) begin
      busy  <= '0;
      older <= '0;
    end else begin
      busy <= (busy & ~send_slot) | write_slot;
      for (int i = 0; i < SLOTS; i++) begin
        if (write_slot[i]) begin
          older[i] <= '0;
        end else begin
          older[i] <= older[i] | write_slot;
        end
      end
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (write_slot[s]) begin
        info[s] <= '{
            core: in_core,
            txn: in_txn,
            kind: in_kind,
            state: in_state,
            error: in_error,
            poison: in_poison
        };
        lines[s] <= in_data;
      end
    end
  end

  // Picked line
  always_comb begin
    send_txn    = '0;
    send_kind   = CORE_FILL_DATA;
    send_state  = STATE_I;
    send_error  = 1'b0;
    send_poison = '0;
    send_data   = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (sent_slot[s]) begin
        send_txn    = info[s].txn;
        send_kind   = info[s].kind;
        send_state  = info[s].state;
        send_error  = info[s].error;
        send_poison = info[s].poison;
        send_data   = lines[s];
      end
    end
  end

endmodule
