// Ring stop testbench definitions

package sp_ring_tb_pkg;
  import sp_pkg::*;

  localparam int MAX_LINK_DELAY = 12;
  localparam int STARVE_WAIT = 16;
  localparam int READY_HOLD_CYCLES = 16;
  localparam int MESSAGE_FLITS = 1 + DATA_FLITS;
  localparam int STOP_PIPELINE = 3;
  localparam int WATCHDOG_CYCLES = 2000;
  localparam int GATE_IDLE_GRACE = 16;
  localparam int PASS_ALLOWANCE = 8;
  localparam int MAX_ERRORS_SHOWN = 20;

  // Port-to-port latencies of an idle stop, without and with a line
  localparam int IDLE_HOP_CYCLES = 5;
  localparam int IDLE_HOP_DATA_CYCLES = 7;
  localparam int IDLE_PASS_CYCLES = 4;
  localparam int IDLE_PASS_DATA_CYCLES = 6;

  // Message identity, carried in the line address field
  localparam int EPOCH_BITS = 4;
  localparam int SEQ_BITS = LINE_ADDR_BITS - EPOCH_BITS - NODE_BITS - 2;

  typedef logic [LINE_ADDR_BITS-1:0] msg_id_t;
  typedef logic [EPOCH_BITS-1:0] epoch_t;
  typedef logic [SEQ_BITS-1:0] seq_t;

  typedef struct packed {
    epoch_t     epoch;
    node_id_t   src;
    msg_class_e msg_class;
    seq_t       seq;
  } id_fields_t;

  typedef struct {
    msg_hdr_t   hdr;
    line_data_t data;
    msg_class_e msg_class;
    longint     inject_cycle;
  } msg_record_t;

  // Messages in flight, shared by the scoreboard and the link checkers
  msg_record_t in_flight[msg_id_t];
  msg_id_t order_q[NUM_NODES][NUM_NODES][NUM_CLASSES][$];
  epoch_t current_epoch;

  int error_count = 0;
  string first_error = "";

  function automatic void report_error(string text);
    if (error_count == 0) first_error = text;
    error_count++;
    if (error_count <= MAX_ERRORS_SHOWN) $display("[%0t] ERROR %s", $time, text);
    if (error_count == MAX_ERRORS_SHOWN) $display("[%0t] further errors are counted only", $time);
  endfunction

  function automatic msg_id_t make_id(epoch_t epoch, node_id_t src, msg_class_e kind, seq_t seq);
    id_fields_t fields;
    fields.epoch = epoch;
    fields.src = src;
    fields.msg_class = kind;
    fields.seq = seq;
    return msg_id_t'(fields);
  endfunction

  function automatic id_fields_t id_fields(msg_id_t id);
    return id_fields_t'(id);
  endfunction

  function automatic string id_text(msg_id_t id);
    id_fields_t fields = id_fields_t'(id);
    return $sformatf(
        "msg(src %0d class %0d seq %0d epoch %0d)",
        fields.src,
        fields.msg_class,
        fields.seq,
        fields.epoch
    );
  endfunction

  // Clockwise when one hop ahead, or opposite from an even node
  function automatic logic route_clockwise(node_id_t src, node_id_t dst);
    node_id_t distance = dst - src;
    return (distance == 2'd1) || ((distance == 2'd2) && !src[0]);
  endfunction

  // True when a message from src to dst leaves stop on the given ring
  function automatic logic on_path(node_id_t stop, node_id_t src, node_id_t dst, logic clockwise);
    node_id_t hops_done;
    node_id_t hops_total;
    if (route_clockwise(src, dst) != clockwise) return 1'b0;
    hops_done  = clockwise ? node_id_t'(stop - src) : node_id_t'(src - stop);
    hops_total = clockwise ? node_id_t'(dst - src) : node_id_t'(src - dst);
    return hops_done < hops_total;
  endfunction

  // Draw random numbers by hashing a counter. Verilator loses the results of functions with
  // inout arguments inside clocked blocks, so no function here takes one.
  localparam longint unsigned GOLDEN = 64'h9e37_79b9_7f4a_7c15;

  function automatic longint unsigned mix(longint unsigned value);
    value ^= value >> 30;
    value *= 64'hbf58_476d_1ce4_e5b9;
    value ^= value >> 27;
    value *= 64'h94d0_49bb_1331_11eb;
    value ^= value >> 31;
    return value;
  endfunction

  function automatic longint unsigned seed_stream(longint unsigned seed, int stream);
    return mix(seed ^ mix(64'(stream + 1) * GOLDEN));
  endfunction

  function automatic longint unsigned advance(longint unsigned state);
    return state + GOLDEN;
  endfunction

  function automatic longint unsigned hash(longint unsigned state, int index);
    return mix(state + 64'(index + 1) * GOLDEN * 64'd3);
  endfunction

  function automatic int unsigned below(longint unsigned value, int unsigned limit);
    return int'((value >> 32) % 64'(limit));
  endfunction

  function automatic line_data_t random_line(longint unsigned state, int first_index);
    line_data_t line;
    for (int i = 0; i < LINE_BITS / 64; i++) line[i*64+:64] = hash(state, first_index + i);
    return line;
  endfunction

  function automatic msg_type_e random_type(longint unsigned value, msg_class_e kind);
    msg_type_e request_types[6] = '{
        MSG_RD_SHARED,
        MSG_RD_UNIQUE,
        MSG_UPGRADE,
        MSG_RD_ONCE,
        MSG_WR_FULL,
        MSG_WR_PTL
    };
    msg_type_e response_types[6] = '{
        MSG_DATA,
        MSG_GRANT_E,
        MSG_RETRY,
        MSG_COMP,
        MSG_SNP_RSP,
        MSG_WB
    };
    case (kind)
      CLASS_REQ: return request_types[below(value, 6)];
      CLASS_SNP: return (below(value, 2) == 0) ? MSG_SNP_SHARED : MSG_SNP_INV;
      default:   return response_types[below(value, 6)];
    endcase
  endfunction

  function automatic int unsigned count_messages_in_flight();
    return in_flight.num();
  endfunction

endpackage
