// Reset, port and gate checks for one ring stop

module sp_ring_stop_monitor
  import sp_pkg::*;
  import sp_ring_tb_pkg::*;
(
    input  logic                           clk,
    input  logic                           checks_on,
    input  longint                         cycle,
    input  logic                           priority_check,
    input  node_id_t                       node,
    input  logic                           rst,
    input  logic                           links_ready,
    input  logic                           slots_settled,
    input  logic                           gate_enable,
    input  logic                           idle_gate_check,
    input  logic                           measure_idle,
           sp_link_if.in                   east_out,
           sp_link_if.in                   west_out,
           sp_link_if.in                   east_in,
           sp_link_if.in                   west_in,
    input  logic         [NUM_CLASSES-1:0] inject_valid,
    input  logic         [NUM_CLASSES-1:0] inject_ready,
    input  msg_hdr_t                       inject_hdr        [NUM_CLASSES],
    input  logic         [NUM_CLASSES-1:0] eject_valid,
    input  logic         [NUM_CLASSES-1:0] eject_ready,
    input  msg_hdr_t                       eject_hdr         [NUM_CLASSES],
    input  line_data_t                     eject_data        [NUM_CLASSES],
    output longint                         idle_cycles,
    output longint                         gate_closed_cycles
);

  int                           cycles_out_of_reset;
  logic                         history_valid;
  logic       [NUM_CLASSES-1:0] eject_held;
  msg_hdr_t                     held_hdr            [NUM_CLASSES];
  line_data_t                   held_data           [NUM_CLASSES];
  int                           quiet_cycles;
  logic                         activity;
  int                           own_waiting;
  int                           east_data_left;
  int                           west_data_left;
  logic                         east_own_header;
  logic                         west_own_header;
  msg_hdr_t                     east_hdr;
  msg_hdr_t                     west_hdr;

  // Arrival order of the messages in each input buffer, and when each injection was offered
  typedef struct {
    msg_id_t id;
    logic    eject;
    longint  arrived;
  } queued_t;

  queued_t                    queued           [          2] [NUM_CLASSES] [$];
  longint                     head_since       [          2] [NUM_CLASSES];
  int                         last_eject_ring  [NUM_CLASSES];
  longint                     shown_since      [NUM_CLASSES];
  longint                     offered_at       [   msg_id_t];
  longint                     valid_since      [NUM_CLASSES];
  logic     [NUM_CLASSES-1:0] valid_before;
  msg_hdr_t                   arriving_hdr     [          2];
  int                         arriving_left    [          2];
  msg_hdr_t                   clockwise_in_hdr;
  msg_hdr_t                   counter_in_hdr;

  assign clockwise_in_hdr = msg_hdr_t'(west_in.flit[HDR_BITS-1:0]);
  assign counter_in_hdr   = msg_hdr_t'(east_in.flit[HDR_BITS-1:0]);

  // Queue a message once its last flit has arrived
  function automatic void track_arrival(int ring, logic valid, logic ready, msg_hdr_t flit_hdr);
    msg_class_e kind;
    if (!ready) begin
      arriving_left[ring] = 0;
      return;
    end
    if (!valid) return;
    if (arriving_left[ring] == 0) begin
      arriving_hdr[ring]  = flit_hdr;
      arriving_left[ring] = flit_hdr.has_data ? DATA_FLITS : 0;
    end else begin
      arriving_left[ring]--;
    end
    if (arriving_left[ring] != 0) return;
    kind = id_fields(arriving_hdr[ring].addr).msg_class;
    if (int'(kind) >= NUM_CLASSES) return;
    if (queued[ring][kind].size() == 0) head_since[ring][kind] = cycle;
    queued[ring][kind].push_back('{id: arriving_hdr[ring].addr,
                                 eject: arriving_hdr[ring].dst_node == node, arrived: cycle});
  endfunction

  function automatic void dequeue(int ring, msg_class_e kind, msg_id_t id);
    foreach (queued[ring][kind][i]) begin
      if (queued[ring][kind][i].id == id) begin
        queued[ring][kind].delete(i);
        if (i == 0) head_since[ring][kind] = cycle;
        return;
      end
    end
  endfunction

  // An injection that has waited less than the starvation wait goes after passing messages
  function automatic void check_departure(int ring, logic own, msg_hdr_t sent_hdr);
    msg_id_t    id = sent_hdr.addr;
    msg_class_e kind = id_fields(sent_hdr.addr).msg_class;
    if (int'(kind) >= NUM_CLASSES) return;
    if (!own) begin
      dequeue(ring, kind, id);
      return;
    end
    if (!offered_at.exists(id)) return;
    if (priority_check && (cycle - offered_at[id] < longint'(STARVE_WAIT))) begin
      foreach (queued[ring][kind][i]) begin
        longint waited;
        waited = cycle - queued[ring][kind][i].arrived;
        if (!queued[ring][kind][i].eject && (waited > longint'(PASS_ALLOWANCE))) begin
          string injected;
          string overtaken;
          injected  = id_text(id);
          overtaken = id_text(queued[ring][kind][i].id);
          report_error($sformatf(
                       "node %0d: %s injected %0d cycles after it was offered",
                       node,
                       injected,
                       cycle - offered_at[id]
                       ));
          report_error($sformatf(
                       "node %0d: %s overtaken after waiting %0d cycles", node, overtaken, waited));
          break;
        end
      end
    end
    offered_at.delete(id);
  endfunction

  // The two input links take turns at each eject port, judged when the message was first shown
  function automatic void check_ejection(int port, msg_hdr_t hdr);
    int         ring;
    int         other;
    msg_class_e kind = msg_class_e'(port);
    ring  = route_clockwise(hdr.src_node, node) ? 0 : 1;
    other = 1 - ring;
    if ((last_eject_ring[port] == ring) && (queued[other][kind].size() != 0) &&
        queued[other][kind][0].eject &&
        (shown_since[port] - head_since[other][kind] > longint'(PASS_ALLOWANCE))) begin
      string waiting;
      waiting = id_text(queued[other][kind][0].id);
      report_error(
          $sformatf(
          "node %0d: class %0d ejected twice from one link while %s waited", node, port, waiting));
    end
    dequeue(ring, kind, hdr.addr);
    last_eject_ring[port] = ring;
  endfunction

  // Headers of this stop's own injections leaving on either output
  assign east_hdr = msg_hdr_t'(east_out.flit[HDR_BITS-1:0]);
  assign west_hdr = msg_hdr_t'(west_out.flit[HDR_BITS-1:0]);
  assign east_own_header = east_out.valid && (east_data_left == 0) && (east_hdr.src_node == node);
  assign west_own_header = west_out.valid && (west_data_left == 0) && (west_hdr.src_node == node);

  // Busy while it holds any message, owes any slot or sees any traffic, so that the idle
  // count starts only when every buffer of the stop is empty and nothing is being sent
  assign activity = rst || !links_ready || !slots_settled || (own_waiting != 0) ||
      east_out.valid || west_out.valid || east_in.valid || west_in.valid ||
      (east_out.credit != '0) || (west_out.credit != '0) || (east_in.credit != '0) ||
      (west_in.credit != '0) || east_out.wake || west_out.wake || east_in.wake || west_in.wake ||
      (inject_valid != '0) || (eject_valid != '0);

  always @(posedge clk) begin
    string ready_text;
    int    accepted_now;
    int    since_reset;
    since_reset = rst ? 0 : cycles_out_of_reset + 1;

    if (checks_on && history_valid) begin
      // Ready is low in reset and in the first cycle after it, and high after that
      // Ready is low in reset and for 16 cycles after it, and high after that
      ready_text = $sformatf("(east %0b west %0b)", east_out.ready, west_out.ready);
      if ((rst || (since_reset <= READY_HOLD_CYCLES)) && (east_out.ready || west_out.ready))
        report_error($sformatf(
                     "node %0d: ready high %s %0d cycles after reset", node, ready_text, since_reset
                     ));
      if (!rst && (since_reset > READY_HOLD_CYCLES) && !(east_out.ready && west_out.ready))
        report_error($sformatf("node %0d: ready low %s out of reset", node, ready_text));

      // Outputs and ports quiet in reset
      if (rst && (east_out.valid || west_out.valid ||
                                        (east_out.credit != '0) || (west_out.credit != '0) ||
                                        east_out.wake || west_out.wake))
        report_error($sformatf("node %0d: valid, credit or wake driven in reset", node));

      if (rst && (inject_ready != '0))
        report_error($sformatf("node %0d: inject ready %b in reset", node, inject_ready));
      if (rst && (eject_valid != '0))
        report_error($sformatf("node %0d: eject valid %b in reset", node, eject_valid));

      // Gate open in reset and until ready rises
      if ((rst || !(east_out.ready && west_out.ready)) && !gate_enable)
        report_error($sformatf("node %0d: gate closed before ready", node));

      // Gate open for every accepted injection
      if (!rst && ((inject_valid & inject_ready) != '0) && !gate_enable)
        report_error($sformatf("node %0d: injection accepted with the gate closed", node));

      // Ejected message held until taken
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (eject_held[c] && !rst) begin
          if (!eject_valid[c])
            report_error($sformatf("node %0d: class %0d eject valid dropped", node, c));
          else if ((eject_hdr[c] != held_hdr[c]) || (eject_data[c] != held_data[c]))
            report_error($sformatf("node %0d: class %0d eject message changed", node, c));
        end
      end

      // Gate closed once the stop has been idle for a while
      if (idle_gate_check && !activity && (quiet_cycles >= GATE_IDLE_GRACE) && gate_enable)
        report_error($sformatf("node %0d: gate open after %0d idle cycles", node, quiet_cycles));
    end

    for (int c = 0; c < NUM_CLASSES; c++) begin
      eject_held[c] <= eject_valid[c] && !eject_ready[c] && !rst;
      held_hdr[c]   <= eject_hdr[c];
      held_data[c]  <= eject_data[c];
    end
    history_valid <= checks_on;
    cycles_out_of_reset <= (since_reset > READY_HOLD_CYCLES) ? READY_HOLD_CYCLES + 1 : since_reset;

    // Pass-through priority and ejection turns
    if (rst || !checks_on) begin
      for (int ring = 0; ring < 2; ring++) begin
        arriving_left[ring] = 0;
        for (int c = 0; c < NUM_CLASSES; c++) queued[ring][c].delete();
      end
      for (int c = 0; c < NUM_CLASSES; c++) last_eject_ring[c] = -1;
      offered_at.delete();
    end else begin
      if (east_out.valid && (east_data_left == 0)) check_departure(0, east_own_header, east_hdr);
      if (west_out.valid && (west_data_left == 0)) check_departure(1, west_own_header, west_hdr);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (eject_valid[c] && !eject_held[c]) shown_since[c] = cycle;
        if (eject_valid[c] && eject_ready[c]) check_ejection(c, eject_hdr[c]);
      end
      track_arrival(0, west_in.valid, west_in.ready && east_out.ready, clockwise_in_hdr);
      track_arrival(1, east_in.valid, east_in.ready && west_out.ready, counter_in_hdr);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (inject_valid[c] && !valid_before[c]) valid_since[c] = cycle;
        if (inject_valid[c] && inject_ready[c]) offered_at[inject_hdr[c].addr] = valid_since[c];
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      valid_before[c] <= inject_valid[c] && !(inject_ready[c] || rst);
    end

    // Accepted injections not yet sent
    if (rst || !checks_on) begin
      own_waiting <= 0;
      east_data_left <= 0;
      west_data_left <= 0;
    end else begin
      accepted_now = $countones(inject_valid & inject_ready);
      own_waiting <= own_waiting + accepted_now - int'(east_own_header) - int'(west_own_header);
      if (east_out.valid)
        east_data_left <= (east_data_left != 0) ? east_data_left - 1 :
            east_hdr.has_data ? DATA_FLITS : 0;
      if (west_out.valid)
        west_data_left <= (west_data_left != 0) ? west_data_left - 1 :
            west_hdr.has_data ? DATA_FLITS : 0;
      if (!east_out.ready) east_data_left <= 0;
      if (!west_out.ready) west_data_left <= 0;
    end
    quiet_cycles <= activity ? 0 : quiet_cycles + 1;

    // Idle gate share, summed over every idle window
    if (!checks_on) begin
      idle_cycles <= 0;
      gate_closed_cycles <= 0;
    end else if (measure_idle) begin
      idle_cycles <= idle_cycles + 1;
      if (!gate_enable) gate_closed_cycles <= gate_closed_cycles + 1;
    end
  end

endmodule
