// Message router checker

module sp_msg_router_checker
  import sp_pkg::*;
#(
    parameter  bit RING_EN = 1'b1,
    localparam int PORTS   = 8
) (
    input logic     clk,
    input logic     rst,
    input node_id_t node_id,

    // Sources in the order cache requests, I/O requests, cache responses,
    // home responses, home snoops, ring requests, snoops and responses
    input logic     [PORTS-1:0] source_valid,
    input logic     [PORTS-1:0] source_ready,
    input msg_hdr_t [PORTS-1:0] source_hdr,

    // Sinks in the order home requests, home responses, cache responses,
    // I/O responses, cache snoops, ring requests, snoops and responses
    input logic       [PORTS-1:0] sink_valid,
    input logic       [PORTS-1:0] sink_ready,
    input msg_hdr_t   [PORTS-1:0] sink_hdr,
    input line_data_t [PORTS-1:0] sink_data,
    input logic                   home_wake
);

  localparam int RING_FIRST = 5;
  localparam int SINK_HOME_REQ = 0;
  localparam int SINK_HOME_RSP = 1;
  localparam int SINK_CACHE_RSP = 2;
  localparam int SINK_IO_RSP = 3;
  localparam int SINK_CACHE_SNP = 4;
  localparam int SINK_RING_REQ = 5;
  localparam int SINK_RING_SNP = 6;
  localparam int SINK_RING_RSP = 7;
  localparam int SINK_DEPTH = 2;

  localparam msg_class_e SOURCE_CLASS[PORTS] = '{
      CLASS_REQ,
      CLASS_REQ,
      CLASS_RSP,
      CLASS_RSP,
      CLASS_SNP,
      CLASS_REQ,
      CLASS_SNP,
      CLASS_RSP
  };

  // Expected sink of a message, from the steering rules
  function automatic int expected_sink(int source, node_id_t destination, msg_type_e msg_type,
                                       logic requester_io, node_id_t node);
    logic stays;
    stays = !RING_EN || (source >= RING_FIRST) || (destination == node);
    case (SOURCE_CLASS[source])
      CLASS_REQ: return stays ? SINK_HOME_REQ : SINK_RING_REQ;
      CLASS_SNP: return stays ? SINK_CACHE_SNP : SINK_RING_SNP;
      default: begin
        if (!stays) return SINK_RING_RSP;
        if (msg_to_home(msg_type)) return SINK_HOME_RSP;
        if (requester_io) return SINK_IO_RSP;
        return SINK_CACHE_RSP;
      end
    endcase
  endfunction

  // Messages held for each sink, counted from the ports
  int held[PORTS];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int sink = 0; sink < PORTS; sink++) begin
        held[sink] <= 0;
      end
    end else begin
      for (int sink = 0; sink < PORTS; sink++) begin
        automatic int change = 0;
        for (int source = 0; source < PORTS; source++) begin
          if (source_valid[source] && source_ready[source] && expected_sink(
                  source,
                  source_hdr[source].dst_node,
                  source_hdr[source].msg_type,
                  source_hdr[source].requester.io,
                  node_id
              ) == sink) begin
            change++;
          end
        end
        if (sink_valid[sink] && sink_ready[sink]) begin
          change--;
        end
        held[sink] <= held[sink] + change;
      end
    end
  end

  for (genvar source = 0; source < PORTS; source++) begin : g_source
    if (RING_EN || source < RING_FIRST) begin : g_used
      source_class :
      assert property (@(posedge clk) disable iff (rst) source_valid[source] |-> msg_class(
          source_hdr[source].msg_type
      ) == SOURCE_CLASS[source])
      else $error("source %0d carries message type %0h", source, source_hdr[source].msg_type);
    end

    // Ejected messages, and without a ring every message, are for this node
    if (RING_EN == (source >= RING_FIRST)) begin : g_local
      source_for_this_node :
      assert property (@(posedge clk) disable iff (rst)
          source_valid[source] |-> source_hdr[source].dst_node == node_id)
      else $error("source %0d message for node %0d", source, source_hdr[source].dst_node);
    end

    no_accept_in_reset :
    assert property (@(posedge clk) rst |-> !source_ready[source])
    else $error("source %0d accepted in reset", source);

    if (!RING_EN && source >= RING_FIRST) begin : g_idle
      ring_source_idle :
      assert property (@(posedge clk) !source_ready[source])
      else $error("standalone router takes from ring port %0d", source);
    end
  end

  for (genvar sink = 0; sink < PORTS; sink++) begin : g_sink
    // Each sink holds the messages steered to it, no more and no fewer
    sink_count :
    assert property (@(posedge clk) disable iff (rst)
        held[sink] <= SINK_DEPTH && (sink_valid[sink] == (held[sink] != 0)))
    else
      $error(
          "sink %0d offers %0b with %0d messages steered to it", sink, sink_valid[sink], held[sink]
      );

    sink_stable :
    assert property (@(posedge clk) disable iff (rst)
        sink_valid[sink] && !sink_ready[sink] |=> sink_valid[sink] && $stable(
        sink_hdr[sink]
    ) && $stable(
        sink_data[sink]
    ))
    else $error("sink %0d changed before it was taken", sink);

    no_offer_in_reset :
    assert property (@(posedge clk) rst |-> !sink_valid[sink])
    else $error("sink %0d offers a message in reset", sink);

    if (sink >= RING_FIRST) begin : g_ring
      inject_for_other_node :
      assert property (@(posedge clk) disable iff (rst)
          sink_valid[sink] |-> sink_hdr[sink].dst_node != node_id)
      else $error("ring sink %0d offers a message for this node", sink);
    end
  end

  // The home wake leads every message offered to the home by a cycle
  home_wake_leads :
  assert property (@(posedge clk) disable iff (rst) $rose(
      sink_valid[SINK_HOME_REQ]
  ) || $rose(
      sink_valid[SINK_HOME_RSP]
  ) |-> $past(
      home_wake
  ))
  else $error("home offered a message without a wake the cycle before");

endmodule

`ifndef SYNTHESIS
bind sp_msg_router sp_msg_router_checker #(
    .RING_EN(RING_EN)
) u_sp_msg_router_checker (
    .clk(clk),
    .rst(rst),
    .node_id(node_id),
    .source_valid({
      ring_eject_rsp.valid,
      ring_eject_snp.valid,
      ring_eject_req.valid,
      home_snp_out.valid,
      home_rsp_out.valid,
      cache_rsp_out.valid,
      io_req_out.valid,
      cache_req_out.valid
    }),
    .source_ready({
      ring_eject_rsp.ready,
      ring_eject_snp.ready,
      ring_eject_req.ready,
      home_snp_out.ready,
      home_rsp_out.ready,
      cache_rsp_out.ready,
      io_req_out.ready,
      cache_req_out.ready
    }),
    .source_hdr({
      ring_eject_rsp.hdr,
      ring_eject_snp.hdr,
      ring_eject_req.hdr,
      home_snp_out.hdr,
      home_rsp_out.hdr,
      cache_rsp_out.hdr,
      io_req_out.hdr,
      cache_req_out.hdr
    }),
    .sink_valid({
      ring_inject_rsp.valid,
      ring_inject_snp.valid,
      ring_inject_req.valid,
      cache_snp_in.valid,
      io_rsp_in.valid,
      cache_rsp_in.valid,
      home_rsp_in.valid,
      home_req_in.valid
    }),
    .sink_ready({
      ring_inject_rsp.ready,
      ring_inject_snp.ready,
      ring_inject_req.ready,
      cache_snp_in.ready,
      io_rsp_in.ready,
      cache_rsp_in.ready,
      home_rsp_in.ready,
      home_req_in.ready
    }),
    .sink_hdr({
      ring_inject_rsp.hdr,
      ring_inject_snp.hdr,
      ring_inject_req.hdr,
      cache_snp_in.hdr,
      io_rsp_in.hdr,
      cache_rsp_in.hdr,
      home_rsp_in.hdr,
      home_req_in.hdr
    }),
    .sink_data({
      ring_inject_rsp.data,
      ring_inject_snp.data,
      ring_inject_req.data,
      cache_snp_in.data,
      io_rsp_in.data,
      cache_rsp_in.data,
      home_rsp_in.data,
      home_req_in.data
    }),
    .home_wake(home_wake)
);
`endif
