// Link bundle checker at the receiving stop

module sp_ring_bundle_checker
  import sp_pkg::*;
  import sp_ring_tb_pkg::*;
(
    input  logic         clk,
    input  logic         checks_on,
    input  logic         measure,
    input  node_id_t     sender,
    input  logic         clockwise,
           sp_link_if.in bundle,
    input  logic         receiver_rst,
    input  logic         receiver_ready,
    input  logic         receiver_gate_enable,
    output longint       flit_cycles,
    output longint       class_flits         [NUM_CLASSES],
    output longint       measured_cycles
);

  typedef enum logic [1:0] {
    EXPECT_HEADER,
    EXPECT_LOW_DATA,
    EXPECT_HIGH_DATA
  } frame_e;

  localparam int PAD_BITS = FLIT_BITS - HDR_BITS;

  logic       wake_before;
  frame_e     frame;
  msg_id_t    current_id;
  string      current_name;
  logic       current_known;
  msg_class_e current_class;
  line_data_t current_data;
  string      where;
  msg_hdr_t   flit_hdr;

  assign flit_hdr = msg_hdr_t'(bundle.flit[HDR_BITS-1:0]);

  always_comb begin
    if (clockwise) where = $sformatf("clockwise bundle from node %0d", sender);
    else where = $sformatf("counter-clockwise bundle from node %0d", sender);
  end

  function automatic void check_header(msg_hdr_t hdr);
    msg_id_t     id = hdr.addr;
    msg_record_t record;
    current_id = id;
    current_name = id_text(id);
    current_known = 1'b0;
    current_class = bundle.flit_class;
    if (bundle.flit[FLIT_BITS-1-:PAD_BITS] != '0)
      report_error($sformatf("%s: header of %s has bits set above the header", where, current_name
                   ));
    if (bundle.last != !hdr.has_data)
      report_error($sformatf(
                   "%s: header of %s has last %0b and has_data %0b",
                   where,
                   current_name,
                   bundle.last,
                   hdr.has_data
                   ));
    if (id_fields(id).epoch != current_epoch) return;
    if (!in_flight.exists(id)) begin
      report_error($sformatf("%s: header of unknown %s", where, current_name));
      return;
    end
    record = in_flight[id];
    current_known = 1'b1;
    current_data = record.data;
    if (hdr != record.hdr)
      report_error(
          $sformatf(
          "%s: header of %s changed: sent %h, on link %h", where, current_name, record.hdr, hdr));
    if (bundle.flit_class != record.msg_class)
      report_error($sformatf(
                   "%s: %s of class %0d carries class %0d",
                   where,
                   current_name,
                   record.msg_class,
                   bundle.flit_class
                   ));
    if (!on_path(sender, hdr.src_node, hdr.dst_node, clockwise))
      report_error($sformatf(
                   "%s: %s from node %0d to node %0d is off its route",
                   where,
                   current_name,
                   hdr.src_node,
                   hdr.dst_node
                   ));
  endfunction

  function automatic void check_data(logic high_half);
    flit_t sent;
    sent = current_data[high_half*FLIT_BITS+:FLIT_BITS];
    if (bundle.flit_class != current_class)
      report_error($sformatf("%s: data flit of %s changed class", where, current_name));
    if (bundle.last != high_half)
      report_error(
          $sformatf(
          "%s: data flit %0d of %s has last %0b", where, high_half, current_name, bundle.last));
    if (current_known && (bundle.flit != sent))
      report_error($sformatf(
                   "%s: data flit %0d of %s changed: sent %h, on link %h",
                   where,
                   high_half,
                   current_name,
                   sent,
                   bundle.flit
                   ));
  endfunction

  always @(posedge clk) begin
    wake_before <= bundle.wake;

    if (checks_on && (bundle.valid || (bundle.credit != '0))) begin
      string traffic;
      traffic = $sformatf("valid %0b credit %b", bundle.valid, bundle.credit);

      // Wake leads every flit and credit, and the receiver's gate is open for it
      if (!wake_before) report_error($sformatf("%s: %s without wake before it", where, traffic));
      // A receiver that is not ready discards what arrives, so its gate may stay closed
      if (!receiver_rst && receiver_ready && !receiver_gate_enable)
        report_error($sformatf("%s: %s arrives with the gate closed", where, traffic));
      if (!bundle.ready)
        report_error($sformatf("%s: %s while the sender is not ready", where, traffic));
    end

    // Framing, content and route
    if (!checks_on || !bundle.ready) begin
      frame <= EXPECT_HEADER;
    end else begin
      case (frame)
        EXPECT_HEADER: begin
          if (bundle.valid) begin
            check_header(flit_hdr);
            if (flit_hdr.has_data) frame <= EXPECT_LOW_DATA;
          end
        end
        EXPECT_LOW_DATA: begin
          if (!bundle.valid) begin
            report_error($sformatf("%s: first data flit of %s missing", where, current_name));
            frame <= EXPECT_HEADER;
          end else begin
            check_data(1'b0);
            frame <= EXPECT_HIGH_DATA;
          end
        end
        default: begin
          if (!bundle.valid) begin
            report_error($sformatf("%s: second data flit of %s missing", where, current_name));
          end else begin
            check_data(1'b1);
          end
          frame <= EXPECT_HEADER;
        end
      endcase
    end

    // Utilization
    if (!measure) begin
      flit_cycles <= 0;
      measured_cycles <= 0;
      for (int c = 0; c < NUM_CLASSES; c++) class_flits[c] <= 0;
    end else begin
      measured_cycles <= measured_cycles + 1;
      if (bundle.valid) begin
        flit_cycles <= flit_cycles + 1;
        if (int'(bundle.flit_class) < NUM_CLASSES)
          class_flits[bundle.flit_class] <= class_flits[bundle.flit_class] + 1;
      end
    end
  end

endmodule
