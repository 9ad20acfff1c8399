// Message router

module sp_msg_router
  import sp_pkg::*;
#(
    parameter bit RING_EN = 1'b1
) (
    input logic     clk,
    input logic     rst,
    input node_id_t node_id,

    // Ring stop side
    sp_msg_if.source ring_inject_req,
    sp_msg_if.source ring_inject_snp,
    sp_msg_if.source ring_inject_rsp,
    sp_msg_if.sink   ring_eject_req,
    sp_msg_if.sink   ring_eject_snp,
    sp_msg_if.sink   ring_eject_rsp,

    // Cache agent
    sp_msg_if.sink   cache_req_out,
    sp_msg_if.sink   cache_rsp_out,
    sp_msg_if.source cache_rsp_in,
    sp_msg_if.source cache_snp_in,

    // I/O agent
    sp_msg_if.sink   io_req_out,
    sp_msg_if.source io_rsp_in,

    // Home agent
           sp_msg_if.source home_req_in,
           sp_msg_if.source home_rsp_in,
           sp_msg_if.sink   home_snp_out,
           sp_msg_if.sink   home_rsp_out,
    output logic            home_wake
);

  // Sources, with the ring ports last
  localparam int LOCAL_SOURCES = 5;
  localparam int SOURCES = RING_EN ? LOCAL_SOURCES + NUM_CLASSES : LOCAL_SOURCES;
  localparam int SOURCE_CACHE_REQ = 0;
  localparam int SOURCE_IO_REQ = 1;
  localparam int SOURCE_CACHE_RSP = 2;
  localparam int SOURCE_HOME_RSP = 3;
  localparam int SOURCE_HOME_SNP = 4;
  localparam int SOURCE_RING_REQ = 5;
  localparam int SOURCE_RING_SNP = 6;
  localparam int SOURCE_RING_RSP = 7;

  // Sinks, with the ring ports last
  localparam int LOCAL_SINKS = 5;
  localparam int SINKS = RING_EN ? LOCAL_SINKS + NUM_CLASSES : LOCAL_SINKS;
  localparam int SINK_HOME_REQ = 0;
  localparam int SINK_HOME_RSP = 1;
  localparam int SINK_CACHE_RSP = 2;
  localparam int SINK_IO_RSP = 3;
  localparam int SINK_CACHE_SNP = 4;
  localparam int SINK_RING_REQ = 5;
  localparam int SINK_RING_SNP = 6;
  localparam int SINK_RING_RSP = 7;

  localparam int SINK_BITS = 3;
  localparam int SINK_DEPTH = 2;

  typedef logic [SINK_BITS-1:0] sink_index_t;

  typedef struct packed {
    msg_hdr_t   hdr;
    line_data_t data;
  } message_t;

  function automatic msg_class_e source_class(int source);
    case (source)
      SOURCE_CACHE_REQ, SOURCE_IO_REQ, SOURCE_RING_REQ: return CLASS_REQ;
      SOURCE_HOME_SNP, SOURCE_RING_SNP: return CLASS_SNP;
      default: return CLASS_RSP;
    endcase
  endfunction

  function automatic msg_class_e sink_class(int sink);
    case (sink)
      SINK_RING_REQ, SINK_HOME_REQ: return CLASS_REQ;
      SINK_RING_SNP, SINK_CACHE_SNP: return CLASS_SNP;
      default: return CLASS_RSP;
    endcase
  endfunction

  // Ejected messages never go back to the ring
  function automatic bit path_exists(int source, int sink);
    return (source_class(source) == sink_class(sink)) &&
        !((source >= LOCAL_SOURCES) && (sink >= LOCAL_SINKS));
  endfunction

  // Sink of one message
  function automatic sink_index_t steer(int source, node_id_t destination, msg_type_e msg_type,
                                        logic requester_io, node_id_t node);
    logic local_node;
    local_node = !RING_EN || (source >= LOCAL_SOURCES) || (destination == node);
    case (source_class(
        source
    ))
      CLASS_REQ: return sink_index_t'(local_node ? SINK_HOME_REQ : SINK_RING_REQ);
      CLASS_SNP: return sink_index_t'(local_node ? SINK_CACHE_SNP : SINK_RING_SNP);
      default: begin
        if (!local_node) begin
          return sink_index_t'(SINK_RING_RSP);
        end else if (msg_to_home(msg_type)) begin
          return sink_index_t'(SINK_HOME_RSP);
        end else if (requester_io) begin
          return sink_index_t'(SINK_IO_RSP);
        end
        return sink_index_t'(SINK_CACHE_RSP);
      end
    endcase
  endfunction

  // Gather the sources
  logic       [SOURCES-1:0] source_valid;
  logic       [SOURCES-1:0] source_ready;
  msg_hdr_t   [SOURCES-1:0] source_hdr;
  line_data_t [SOURCES-1:0] source_data;

  assign source_valid[SOURCE_CACHE_REQ] = cache_req_out.valid;
  assign source_valid[SOURCE_IO_REQ]    = io_req_out.valid;
  assign source_valid[SOURCE_CACHE_RSP] = cache_rsp_out.valid;
  assign source_valid[SOURCE_HOME_RSP]  = home_rsp_out.valid;
  assign source_valid[SOURCE_HOME_SNP]  = home_snp_out.valid;
  assign source_hdr[SOURCE_CACHE_REQ]   = cache_req_out.hdr;
  assign source_hdr[SOURCE_IO_REQ]      = io_req_out.hdr;
  assign source_hdr[SOURCE_CACHE_RSP]   = cache_rsp_out.hdr;
  assign source_hdr[SOURCE_HOME_RSP]    = home_rsp_out.hdr;
  assign source_hdr[SOURCE_HOME_SNP]    = home_snp_out.hdr;
  assign source_data[SOURCE_CACHE_REQ]  = cache_req_out.data;
  assign source_data[SOURCE_IO_REQ]     = io_req_out.data;
  assign source_data[SOURCE_CACHE_RSP]  = cache_rsp_out.data;
  assign source_data[SOURCE_HOME_RSP]   = home_rsp_out.data;
  assign source_data[SOURCE_HOME_SNP]   = home_snp_out.data;
  assign cache_req_out.ready            = source_ready[SOURCE_CACHE_REQ];
  assign io_req_out.ready               = source_ready[SOURCE_IO_REQ];
  assign cache_rsp_out.ready            = source_ready[SOURCE_CACHE_RSP];
  assign home_rsp_out.ready             = source_ready[SOURCE_HOME_RSP];
  assign home_snp_out.ready             = source_ready[SOURCE_HOME_SNP];

  if (RING_EN) begin : g_ring_sources
    assign source_valid[SOURCE_RING_REQ] = ring_eject_req.valid;
    assign source_valid[SOURCE_RING_SNP] = ring_eject_snp.valid;
    assign source_valid[SOURCE_RING_RSP] = ring_eject_rsp.valid;
    assign source_hdr[SOURCE_RING_REQ]   = ring_eject_req.hdr;
    assign source_hdr[SOURCE_RING_SNP]   = ring_eject_snp.hdr;
    assign source_hdr[SOURCE_RING_RSP]   = ring_eject_rsp.hdr;
    assign source_data[SOURCE_RING_REQ]  = ring_eject_req.data;
    assign source_data[SOURCE_RING_SNP]  = ring_eject_snp.data;
    assign source_data[SOURCE_RING_RSP]  = ring_eject_rsp.data;
    assign ring_eject_req.ready          = source_ready[SOURCE_RING_REQ];
    assign ring_eject_snp.ready          = source_ready[SOURCE_RING_SNP];
    assign ring_eject_rsp.ready          = source_ready[SOURCE_RING_RSP];
  end else begin : g_no_ring_sources
    assign ring_eject_req.ready = 1'b0;
    assign ring_eject_snp.ready = 1'b0;
    assign ring_eject_rsp.ready = 1'b0;
  end

  // Steer every source to one sink
  sink_index_t [SOURCES-1:0] source_sink;

  for (genvar source = 0; source < SOURCES; source++) begin : g_steer
    assign source_sink[source] = steer(
        source,
        source_hdr[source].dst_node,
        source_hdr[source].msg_type,
        source_hdr[source].requester.io,
        node_id
    );
  end

  // Arbitrate each sink round-robin over its sources and queue the winner
  logic     [SINKS-1:0][SOURCES-1:0] sink_grant;
  logic     [SINKS-1:0]              sink_space;
  logic     [SINKS-1:0]              sink_requested;
  logic     [SINKS-1:0]              sink_push;
  logic     [SINKS-1:0]              sink_valid;
  logic     [SINKS-1:0]              sink_ready;
  message_t [SINKS-1:0]              sink_message;

  for (genvar sink = 0; sink < SINKS; sink++) begin : g_sink
    logic     [SOURCES-1:0] request;
    message_t               winner;
    logic                   queue_valid;

    // Offer nothing while in reset
    assign sink_valid[sink] = queue_valid && !rst;

    for (genvar source = 0; source < SOURCES; source++) begin : g_request
      if (path_exists(source, sink)) begin : g_path
        assign request[source] = source_valid[source] &&
              (source_sink[source] == sink_index_t'(sink));
      end else begin : g_no_path
        assign request[source] = 1'b0;
      end
    end

    sp_rr_arb #(
        .N(SOURCES)
    ) u_arb (
        .clk    (clk),
        .rst    (rst),
        .request(request),
        .accept (sink_space[sink]),
        .grant  (sink_grant[sink])
    );

    // Snoops never carry a line, so their sinks keep no data
    always_comb begin
      winner = '0;
      for (int source = 0; source < SOURCES; source++) begin
        if (sink_grant[sink][source]) begin
          winner.hdr = source_hdr[source];
          if (sink_class(sink) != CLASS_SNP) begin
            winner.data = source_data[source];
          end
        end
      end
    end

    assign sink_requested[sink] = request != '0;
    assign sink_push[sink] = sink_requested[sink] && sink_space[sink];

    // The queue fill level is not needed, so its pin is left open
    /* verilator lint_off PINCONNECTEMPTY */
    sp_fifo #(
        .DEPTH (SINK_DEPTH),
        .data_t(message_t)
    ) u_queue (
        .clk      (clk),
        .rst      (rst),
        .in_valid (sink_push[sink]),
        .in_ready (sink_space[sink]),
        .in_data  (winner),
        .out_valid(queue_valid),
        .out_ready(sink_ready[sink] && !rst),
        .out_data (sink_message[sink]),
        .count    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // A source moves when it wins the sink it is steered to
  for (genvar source = 0; source < SOURCES; source++) begin : g_ready
    assign source_ready[source] = !rst && sink_space[source_sink[source]] &&
        sink_grant[source_sink[source]][source];
  end

  // Wake the home a cycle ahead of its messages, from every source steered to it
  assign home_wake = !rst && (sink_requested[SINK_HOME_REQ] || sink_requested[SINK_HOME_RSP]);

  // Drive the sinks
  assign home_req_in.valid = sink_valid[SINK_HOME_REQ];
  assign home_rsp_in.valid = sink_valid[SINK_HOME_RSP];
  assign cache_rsp_in.valid = sink_valid[SINK_CACHE_RSP];
  assign io_rsp_in.valid = sink_valid[SINK_IO_RSP];
  assign cache_snp_in.valid = sink_valid[SINK_CACHE_SNP];
  assign home_req_in.hdr = sink_message[SINK_HOME_REQ].hdr;
  assign home_rsp_in.hdr = sink_message[SINK_HOME_RSP].hdr;
  assign cache_rsp_in.hdr = sink_message[SINK_CACHE_RSP].hdr;
  assign io_rsp_in.hdr = sink_message[SINK_IO_RSP].hdr;
  assign cache_snp_in.hdr = sink_message[SINK_CACHE_SNP].hdr;
  assign home_req_in.data = sink_message[SINK_HOME_REQ].data;
  assign home_rsp_in.data = sink_message[SINK_HOME_RSP].data;
  assign cache_rsp_in.data = sink_message[SINK_CACHE_RSP].data;
  assign io_rsp_in.data = sink_message[SINK_IO_RSP].data;
  assign cache_snp_in.data = sink_message[SINK_CACHE_SNP].data;
  assign sink_ready[SINK_HOME_REQ] = home_req_in.ready;
  assign sink_ready[SINK_HOME_RSP] = home_rsp_in.ready;
  assign sink_ready[SINK_CACHE_RSP] = cache_rsp_in.ready;
  assign sink_ready[SINK_IO_RSP] = io_rsp_in.ready;
  assign sink_ready[SINK_CACHE_SNP] = cache_snp_in.ready;

  if (RING_EN) begin : g_ring_sinks
    assign ring_inject_req.valid     = sink_valid[SINK_RING_REQ];
    assign ring_inject_snp.valid     = sink_valid[SINK_RING_SNP];
    assign ring_inject_rsp.valid     = sink_valid[SINK_RING_RSP];
    assign ring_inject_req.hdr       = sink_message[SINK_RING_REQ].hdr;
    assign ring_inject_snp.hdr       = sink_message[SINK_RING_SNP].hdr;
    assign ring_inject_rsp.hdr       = sink_message[SINK_RING_RSP].hdr;
    assign ring_inject_req.data      = sink_message[SINK_RING_REQ].data;
    assign ring_inject_snp.data      = sink_message[SINK_RING_SNP].data;
    assign ring_inject_rsp.data      = sink_message[SINK_RING_RSP].data;
    assign sink_ready[SINK_RING_REQ] = ring_inject_req.ready;
    assign sink_ready[SINK_RING_SNP] = ring_inject_snp.ready;
    assign sink_ready[SINK_RING_RSP] = ring_inject_rsp.ready;
  end else begin : g_no_ring_sinks
    assign ring_inject_req.valid = 1'b0;
    assign ring_inject_snp.valid = 1'b0;
    assign ring_inject_rsp.valid = 1'b0;
    assign ring_inject_req.hdr   = '0;
    assign ring_inject_snp.hdr   = '0;
    assign ring_inject_rsp.hdr   = '0;
    assign ring_inject_req.data  = '0;
    assign ring_inject_snp.data  = '0;
    assign ring_inject_rsp.data  = '0;
  end

endmodule
