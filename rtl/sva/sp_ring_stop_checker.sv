// Ring stop checker

module sp_ring_stop_checker
  import sp_pkg::*;
#(
    parameter int REQ_SLOTS = 8,
    parameter int SNP_SLOTS = 4,
    parameter int RSP_SLOTS = 12,
    localparam int LINKS = 2,
    localparam int MAX_SLOTS = (REQ_SLOTS > SNP_SLOTS) ?
        ((REQ_SLOTS > RSP_SLOTS) ? REQ_SLOTS : RSP_SLOTS) :
        ((SNP_SLOTS > RSP_SLOTS) ? SNP_SLOTS : RSP_SLOTS),
    localparam int COUNT_BITS = $clog2(MAX_SLOTS + 1)
) (
    input logic     clk,
    input logic     rst,
    input node_id_t node_id,
    input logic     gate_enable,
    input logic     stop_ready,

    // Link ports, east first
    input logic       [LINKS-1:0]                  in_valid,
    input logic       [LINKS-1:0]                  in_last,
    input msg_class_e [LINKS-1:0]                  in_class,
    input flit_t      [LINKS-1:0]                  in_flit,
    input logic       [LINKS-1:0][NUM_CLASSES-1:0] in_credit,
    input logic       [LINKS-1:0]                  in_wake,
    input logic       [LINKS-1:0]                  in_ready,
    input logic       [LINKS-1:0]                  out_valid,
    input logic       [LINKS-1:0]                  out_last,
    input msg_class_e [LINKS-1:0]                  out_class,
    input flit_t      [LINKS-1:0]                  out_flit,
    input logic       [LINKS-1:0][NUM_CLASSES-1:0] out_credit,
    input logic       [LINKS-1:0]                  out_wake,

    // Router ports
    input logic       [NUM_CLASSES-1:0] inject_valid,
    input msg_hdr_t   [NUM_CLASSES-1:0] inject_hdr,
    input logic       [NUM_CLASSES-1:0] eject_valid,
    input logic       [NUM_CLASSES-1:0] eject_ready,
    input msg_hdr_t   [NUM_CLASSES-1:0] eject_hdr,
    input line_data_t [NUM_CLASSES-1:0] eject_data,

    // Internal state, east link first
    input logic       [LINKS-1:0]                                  link_up,
    input logic       [LINKS-1:0][NUM_CLASSES-1:0][COUNT_BITS-1:0] credit_count,
    input logic       [LINKS-1:0][NUM_CLASSES-1:0]                 credit_one,
    input logic       [LINKS-1:0][NUM_CLASSES-1:0]                 credit_two,
    input logic       [LINKS-1:0]                                  pick_pass,
    input logic       [LINKS-1:0]                                  pick_inject,
    input logic       [LINKS-1:0][NUM_CLASSES-1:0]                 pass_grant,
    input logic       [LINKS-1:0][NUM_CLASSES-1:0]                 inject_grant,
    input logic       [LINKS-1:0][NUM_CLASSES-1:0]                 urgent,
    input logic       [LINKS-1:0][NUM_CLASSES-1:0]                 queue_valid,
    input logic       [LINKS-1:0][NUM_CLASSES-1:0]                 pass_valid,
    input logic       [LINKS-1:0][NUM_CLASSES-1:0]                 pass_waiting,
    input logic       [LINKS-1:0][NUM_CLASSES-1:0][COUNT_BITS-1:0] occupied,
    input logic       [LINKS-1:0][NUM_CLASSES-1:0][COUNT_BITS-1:0] granted,
    input logic       [LINKS-1:0]                                  header_flit,
    input msg_class_e [LINKS-1:0]                                  header_class
);

  localparam int CLASS_SLOTS[NUM_CLASSES] = '{REQ_SLOTS, SNP_SLOTS, RSP_SLOTS};

  // Worst case from an urgent injection with credits to its header: the rest
  // of the current message, then one message of each other urgent class
  localparam int URGENT_BOUND = 8;

  typedef logic [COUNT_BITS-1:0] count_t;

  for (genvar link = 0; link < LINKS; link++) begin : g_link

    // Credits and slots stay within the slot count
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      credit_in_range :
      assert property (@(posedge clk) disable iff (rst)
          credit_count[link][c] <= count_t'(CLASS_SLOTS[c]))
      else $error("link %0d class %0d holds %0d credits", link, c, credit_count[link][c]);

      slots_in_range :
      assert property (@(posedge clk) disable iff (rst)
          occupied[link][c] + granted[link][c] <= count_t'(CLASS_SLOTS[c]))
      else $error("link %0d class %0d slots over count", link, c);

      // Headers spend a credit they hold, two for an injection
      pass_has_credit :
      assert property (@(posedge clk) disable iff (rst)
          pick_pass[link] && pass_grant[link][c] |-> credit_one[link][c])
      else $error("link %0d class %0d passes a header without a credit", link, c);

      inject_has_credits :
      assert property (@(posedge clk) disable iff (rst)
          pick_inject[link] && inject_grant[link][c] |-> credit_two[link][c])
      else $error("link %0d class %0d injects without two credits", link, c);

      // An urgent injection holds back passing messages of its class
      urgent_holds_pass :
      assert property (@(posedge clk) disable iff (rst)
          urgent[link][c] && queue_valid[link][c] |-> !(pick_pass[link] && pass_grant[link][c]))
      else $error("link %0d class %0d passes ahead of an urgent injection", link, c);

      // Passing messages of a class go ahead of its injections, including
      // those queued behind a message for this node
      pass_counted :
      assert property (@(posedge clk) disable iff (rst)
          pass_valid[link][c] |-> pass_waiting[link][c])
      else $error("link %0d class %0d passing message not counted", link, c);

      pass_before_inject :
      assert property (@(posedge clk) disable iff (rst)
          pick_inject[link] && inject_grant[link][c] && !urgent[link][c] |->
          !pass_waiting[link][c])
      else $error("link %0d class %0d injects ahead of a passing message", link, c);

      urgent_goes :
      assert property (@(posedge clk) disable iff (rst || !link_up[link])
          urgent[link][c] && credit_two[link][c] |->
          ##[0:URGENT_BOUND] (pick_inject[link] && inject_grant[link][c]))
      else $error("link %0d class %0d urgent injection not sent", link, c);
    end

    // Nothing leaves the stop in reset
    quiet_in_reset :
    assert property (@(posedge clk) rst |-> !out_valid[link] && out_credit[link] == '0 &&
        !out_wake[link])
    else $error("link %0d valid, credit or wake in reset", link);

    // The neighbour sends a header only into a slot it was given
    header_has_slot :
    assert property (@(posedge clk) disable iff (rst)
        header_flit[link] |-> granted[link][header_class[link]] != '0)
    else $error("link %0d header arrived without a credit", link);

    // The gate is open whenever a flit or credit arrives
    gate_open_on_arrival :
    assert property (@(posedge clk) disable iff (rst)
        in_valid[link] || (in_credit[link] != '0) |-> gate_enable)
    else $error("link %0d flit or credit arrived with the gate closed", link);

    // Wake leads every flit and credit by one cycle
    wake_before_input :
    assert property (@(posedge clk) disable iff (rst)
        in_valid[link] || (in_credit[link] != '0) |-> $past(
        in_wake[link]
    ))
    else $error("link %0d input flit or credit without wake", link);

    wake_before_output :
    assert property (@(posedge clk) disable iff (rst)
        out_valid[link] || (out_credit[link] != '0) |-> $past(
        out_wake[link]
    ))
    else $error("link %0d output flit or credit without wake", link);
  end

  // Check framing on every link port, with one header and then two data
  // flits on consecutive cycles when has_data is set, all of one class
  localparam int PORTS = 2 * LINKS;

  logic       [PORTS-1:0] port_valid;
  logic       [PORTS-1:0] port_last;
  msg_class_e [PORTS-1:0] port_class;
  flit_t      [PORTS-1:0] port_flit;
  logic       [PORTS-1:0] port_up;

  // Inputs are framed once the stop is ready, and outputs lag the link
  // state by the two output stages
  logic       [LINKS-1:0] link_up_stage1;
  logic       [LINKS-1:0] link_up_stage2;

  always_ff @(posedge clk) begin
    if (rst) begin
      link_up_stage1 <= '0;
      link_up_stage2 <= '0;
    end else begin
      link_up_stage1 <= link_up;
      link_up_stage2 <= link_up_stage1;
    end
  end

  assign port_valid = {out_valid, in_valid};
  assign port_last  = {out_last, in_last};
  assign port_class = {out_class, in_class};
  assign port_flit  = {out_flit, in_flit};
  assign port_up    = {link_up & link_up_stage1 & link_up_stage2, in_ready & {LINKS{stop_ready}}};

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic [1:0] remaining;
    msg_class_e message_class;
    // Only has_data is read from the header
    /* verilator lint_off UNUSEDSIGNAL */
    msg_hdr_t header;
    /* verilator lint_on UNUSEDSIGNAL */

    assign header = port_flit[port][HDR_BITS-1:0];

    always_ff @(posedge clk) begin
      if (rst || !port_up[port]) begin
        remaining     <= '0;
        message_class <= CLASS_REQ;
      end else if (port_valid[port]) begin
        if (remaining == '0) begin
          remaining     <= header.has_data ? 2'd2 : 2'd0;
          message_class <= port_class[port];
        end else begin
          remaining <= remaining - 1'b1;
        end
      end
    end

    header_last :
    assert property (@(posedge clk) disable iff (rst || !port_up[port])
        port_valid[port] && (remaining == '0) |-> port_last[port] == !header.has_data)
    else $error("port %0d header last does not match has_data", port);

    data_in_order :
    assert property (@(posedge clk) disable iff (rst || !port_up[port])
        remaining != '0 |-> port_valid[port] && (port_class[port] == message_class) &&
        (port_last[port] == (remaining == 2'd1)))
    else $error("port %0d message interleaved or cut short", port);
  end

  // Router side
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_router
    inject_names_other_node :
    assert property (@(posedge clk) disable iff (rst)
        inject_valid[c] |-> inject_hdr[c].dst_node != node_id)
    else $error("class %0d injection names this node", c);

    eject_for_this_node :
    assert property (@(posedge clk) disable iff (rst)
        eject_valid[c] |-> eject_hdr[c].dst_node == node_id)
    else $error("class %0d ejection for node %0d", c, eject_hdr[c].dst_node);

    eject_stable :
    assert property (@(posedge clk) disable iff (rst)
        eject_valid[c] && !eject_ready[c] |=> eject_valid[c] &&
        $stable(
        eject_hdr[c]
    ) && $stable(
        eject_data[c]
    ))
    else $error("class %0d ejection changed before it was taken", c);

    eject_class :
    assert property (@(posedge clk) disable iff (rst) eject_valid[c] |-> msg_class(
        eject_hdr[c].msg_type
    ) == msg_class_e'(c))
    else $error("class %0d ejection carries another class", c);
  end

`ifdef SP_COVER
  logic [NUM_CLASSES-1:0] out_of_credit;

  // Find classes whose downstream slots are all taken on a live link
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      out_of_credit[c] = 1'b0;
      for (int l = 0; l < LINKS; l++) begin
        if (link_up[l] && credit_count[l][c] == '0) out_of_credit[c] = 1'b1;
      end
    end
  end

  covergroup ring_stop_events_cg @(posedge clk iff !rst);
    request_slots_full: coverpoint out_of_credit[0] {bins hit = {1'b1};}
    snoop_slots_full: coverpoint out_of_credit[1] {bins hit = {1'b1};}
    response_slots_full: coverpoint out_of_credit[2] {bins hit = {1'b1};}
    inject_waits_for_pass: coverpoint |(pick_pass & ~pick_inject) && |inject_valid {
      bins hit = {1'b1};
    }
  endgroup

  ring_stop_events_cg ring_stop_events = new();
`endif

endmodule

`ifndef SYNTHESIS
bind sp_ring_stop sp_ring_stop_checker #(
    .REQ_SLOTS(REQ_SLOTS),
    .SNP_SLOTS(SNP_SLOTS),
    .RSP_SLOTS(RSP_SLOTS)
) u_sp_ring_stop_checker (
    .clk         (clk),
    .rst         (rst),
    .node_id     (node_id),
    .gate_enable (gate_enable),
    .stop_ready  (stop_ready),
    .in_valid    ({west_in.valid, east_in.valid}),
    .in_last     ({west_in.last, east_in.last}),
    .in_class    ({west_in.flit_class, east_in.flit_class}),
    .in_flit     ({west_in.flit, east_in.flit}),
    .in_credit   ({west_in.credit, east_in.credit}),
    .in_wake     ({west_in.wake, east_in.wake}),
    .in_ready    ({west_in.ready, east_in.ready}),
    .out_valid   ({west_out.valid, east_out.valid}),
    .out_last    ({west_out.last, east_out.last}),
    .out_class   ({west_out.flit_class, east_out.flit_class}),
    .out_flit    ({west_out.flit, east_out.flit}),
    .out_credit  ({west_out.credit, east_out.credit}),
    .out_wake    ({west_out.wake, east_out.wake}),
    .inject_valid({inject_rsp.valid, inject_snp.valid, inject_req.valid}),
    .inject_hdr  ({inject_rsp.hdr, inject_snp.hdr, inject_req.hdr}),
    .eject_valid ({eject_rsp.valid, eject_snp.valid, eject_req.valid}),
    .eject_ready ({eject_rsp.ready, eject_snp.ready, eject_req.ready}),
    .eject_hdr   ({eject_rsp.hdr, eject_snp.hdr, eject_req.hdr}),
    .eject_data  ({eject_rsp.data, eject_snp.data, eject_req.data}),
    .link_up     (link_up),
    .credit_count({u_west_output.credit_count, u_east_output.credit_count}),
    .credit_one  ({u_west_output.credit_one, u_east_output.credit_one}),
    .credit_two  ({u_west_output.credit_two, u_east_output.credit_two}),
    .pick_pass   ({u_west_output.pick_pass, u_east_output.pick_pass}),
    .pick_inject ({u_west_output.pick_inject, u_east_output.pick_inject}),
    .pass_grant  ({u_west_output.pass_grant, u_east_output.pass_grant}),
    .inject_grant({u_west_output.inject_grant, u_east_output.inject_grant}),
    .urgent      ({u_west_output.urgent, u_east_output.urgent}),
    .queue_valid ({u_west_output.queue_valid, u_east_output.queue_valid}),
    .pass_valid  ({u_west_output.pass_valid, u_east_output.pass_valid}),
    .pass_waiting({u_west_output.pass_waiting, u_east_output.pass_waiting}),
    .occupied    ({u_west_input.occupied, u_east_input.occupied}),
    .granted     ({u_west_input.granted, u_east_input.granted}),
    .header_flit ({u_west_input.header_flit, u_east_input.header_flit}),
    .header_class({u_west_input.flit_class_q, u_east_input.flit_class_q})
);
`endif
