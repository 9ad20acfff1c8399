// Credit and bubble checker for one ring direction of one link

module sp_ring_credit_checker
  import sp_pkg::*;
  import sp_ring_tb_pkg::*;
(
    input  logic         clk,
    input  logic         checks_on,
    input  node_id_t     sender,
    input  logic         clockwise,
    input  int           slots       [NUM_CLASSES],
    input  logic         sender_rst,
    input  logic         receiver_rst,
           sp_link_if.in forward_out,
           sp_link_if.in forward_in,
           sp_link_if.in reverse_out,
           sp_link_if.in reverse_in,
    output int           held        [NUM_CLASSES],
    output int           outstanding [NUM_CLASSES]
);

  // Data flits still to come after the last header, at each end
  int    sent_data_left;
  int    received_data_left;
  logic  sender_down_before;
  logic  receiver_down_before;
  string where;

  always_comb begin
    if (clockwise) where = $sformatf("clockwise link from node %0d", sender);
    else where = $sformatf("counter-clockwise link from node %0d", sender);
  end

  always @(posedge clk) begin
    logic     sender_down;
    logic     receiver_down;
    logic     header_sent;
    logic     header_received;
    msg_hdr_t sent_hdr;
    msg_hdr_t received_hdr;

    // Each end drops its credits while either end is not ready
    sender_down = !checks_on || sender_rst || !forward_out.ready || !reverse_in.ready;
    receiver_down = !checks_on || receiver_rst || !reverse_out.ready || !forward_in.ready;
    sent_hdr = msg_hdr_t'(forward_out.flit[HDR_BITS-1:0]);
    received_hdr = msg_hdr_t'(forward_in.flit[HDR_BITS-1:0]);

    // Find header flits at both ends
    header_sent = forward_out.valid && (sent_data_left == 0);
    if (!checks_on || sender_rst || !forward_out.ready) sent_data_left <= 0;
    else if (header_sent) sent_data_left <= sent_hdr.has_data ? DATA_FLITS : 0;
    else if (forward_out.valid) sent_data_left <= sent_data_left - 1;

    header_received = forward_in.valid && (received_data_left == 0) && !receiver_down;
    if (receiver_down) received_data_left <= 0;
    else if (header_received) received_data_left <= received_hdr.has_data ? DATA_FLITS : 0;
    else if (forward_in.valid) received_data_left <= received_data_left - 1;

    // Sender credits, with two needed to inject and one to pass
    if (sender_down) begin
      if (checks_on && forward_out.valid && sender_down_before)
        report_error($sformatf("%s: flit sent while the receiver is not ready", where));
      for (int c = 0; c < NUM_CLASSES; c++) held[c] <= 0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int    available;
        int    needed;
        string name;
        available = held[c] + int'(reverse_in.credit[c]);
        if (header_sent && (int'(forward_out.flit_class) == c)) begin
          needed = (sent_hdr.src_node == sender) ? 2 : 1;
          name   = id_text(sent_hdr.addr);
          if (available < needed)
            report_error($sformatf(
                         "%s: %s sent with %0d credits, needs %0d", where, name, available, needed
                         ));
          available = (available > 0) ? available - 1 : 0;
        end
        held[c] <= available;
      end
    end
    sender_down_before <= sender_down;

    // Slots returned by the receiver against headers it has received
    if (receiver_down) begin
      if (checks_on && (reverse_out.credit != '0) && receiver_down_before)
        report_error($sformatf("%s: credit returned while the link is down", where));
      for (int c = 0; c < NUM_CLASSES; c++) outstanding[c] <= 0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int count;
        count = outstanding[c] + int'(reverse_out.credit[c]);
        if (header_received && (int'(forward_in.flit_class) == c)) count = count - 1;
        if (count > slots[c])
          report_error($sformatf(
                       "%s: %0d class %0d slots returned of %0d", where, count, c, slots[c]));
        if (count < 0)
          report_error($sformatf("%s: class %0d message arrived with no slot for it", where, c));
        outstanding[c] <= count;
      end
    end
    receiver_down_before <= receiver_down;
  end

endmodule
