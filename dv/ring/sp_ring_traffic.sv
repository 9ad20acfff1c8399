// Injection traffic model for one node and class

module sp_ring_traffic
  import sp_pkg::*;
  import sp_ring_tb_pkg::*;
#(
    parameter node_id_t   NODE      = '0,
    parameter msg_class_e MSG_CLASS = CLASS_REQ
) (
    input  logic            clk,
    input  logic            init,
    input  logic            rst,
    input  longint unsigned seed,
    input  epoch_t          epoch,
    input  logic            enable,
    input  int              rate,
    input  int              data_percent,
    input  logic            force_one,
    input  logic            force_at_link_up,
    input  logic            links_ready,
           sp_msg_if.source inject,
    output int              accepted,
    output logic            pending
);

  longint unsigned random_state;
  seq_t            next_seq;
  logic            links_ready_seen;

  // Build every field from one state, so a message costs one draw
  function automatic msg_hdr_t build_header(longint unsigned state, seq_t seq, epoch_t msg_epoch);
    msg_hdr_t hdr;
    hdr = msg_hdr_t'({hash(state, 0), hash(state, 1), hash(state, 2), hash(state, 3)});
    hdr.msg_type = random_type(hash(state, 4), MSG_CLASS);
    hdr.src_node = NODE;
    hdr.dst_node = NODE + node_id_t'(1 + below(hash(state, 5), NUM_NODES - 1));
    hdr.addr = make_id(msg_epoch, NODE, MSG_CLASS, seq);
    hdr.has_data = below(hash(state, 6), 100) < data_percent;
    return hdr;
  endfunction

  // Offer one message at a time and hold it until accepted
  always @(posedge clk) begin
    logic start;
    logic done;
    if (init) begin
      random_state = seed_stream(seed, int'(NODE) * NUM_CLASSES + int'(MSG_CLASS));
      next_seq <= '0;
      accepted <= 0;
      inject.valid <= 1'b0;
      inject.hdr <= '0;
      inject.data <= '0;
      links_ready_seen <= 1'b0;
    end else begin
      done = inject.valid && inject.ready;
      if (done && !rst) accepted <= accepted + 1;

      start = 1'b0;
      if (!inject.valid || done) begin
        random_state = advance(random_state);
        if (enable && (below(mix(random_state), 1000) < rate)) start = 1'b1;
        if (force_one) start = 1'b1;
        if (force_at_link_up && links_ready && !links_ready_seen) start = 1'b1;
      end else if (rst && !enable && !force_one) begin
        inject.valid <= 1'b0;
      end else if (inject.hdr.addr[LINE_ADDR_BITS-1-:EPOCH_BITS] != epoch) begin
        // Replace a message built before a ring reset, so that every accepted message is checked
        start = 1'b1;
      end

      if (start) begin
        random_state = advance(random_state);
        inject.hdr <= build_header(random_state, next_seq, epoch);
        inject.data <= random_line(random_state, 8);
        next_seq <= next_seq + 1'b1;
        inject.valid <= 1'b1;
      end else if (done) begin
        inject.valid <= 1'b0;
      end
      links_ready_seen <= links_ready;
    end
  end

  assign pending = inject.valid;

endmodule
