// Ring stop credit and order checker

module sp_ring_formal_checker
  import sp_pkg::*;
#(
    parameter int STOPS = 2,
    parameter int REQ_SLOTS = 2,
    parameter int SNP_SLOTS = 2,
    parameter int RSP_SLOTS = 2,
    localparam int SIDES = 2,
    localparam int MAX_SLOTS = (REQ_SLOTS > SNP_SLOTS) ?
        ((REQ_SLOTS > RSP_SLOTS) ? REQ_SLOTS : RSP_SLOTS) :
        ((SNP_SLOTS > RSP_SLOTS) ? SNP_SLOTS : RSP_SLOTS),
    localparam int COUNT_BITS = $clog2(MAX_SLOTS + 1),
    localparam int TOTAL_BITS = COUNT_BITS + 4
) (
    input logic clk,
    input logic ring_reset,

    // Credit loops, by sender stop, side and class
    input logic [STOPS-1:0][SIDES-1:0]                                  loop_exists,
    input logic [STOPS-1:0][SIDES-1:0][NUM_CLASSES-1:0][TOTAL_BITS-1:0] loop_total,
    input logic [STOPS-1:0][SIDES-1:0][NUM_CLASSES-1:0][COUNT_BITS-1:0] credit_count,
    input logic [STOPS-1:0][SIDES-1:0][NUM_CLASSES-1:0]                 credit_in,
    input logic [STOPS-1:0][SIDES-1:0][NUM_CLASSES-1:0]                 spend,

    // Receivers, by stop, side and class
    input logic [STOPS-1:0][SIDES-1:0]                                  flit_valid_q,
    input logic [STOPS-1:0][SIDES-1:0]                                  link_up,
    input logic [STOPS-1:0][SIDES-1:0]                                  input_header,
    input logic [STOPS-1:0][SIDES-1:0]                                  accept_header,
    input logic [STOPS-1:0][SIDES-1:0]                                  data_flit,
    input logic [STOPS-1:0][SIDES-1:0][NUM_CLASSES-1:0][COUNT_BITS-1:0] buffer_count,
    input logic [STOPS-1:0][SIDES-1:0][NUM_CLASSES-1:0]                 buffer_header,
    input logic [STOPS-1:0][SIDES-1:0][NUM_CLASSES-1:0]                 buffer_commit,
    input logic [STOPS-1:0][SIDES-1:0][NUM_CLASSES-1:0]                 buffer_pop,

    // Marked messages of the ordered stream
    input logic       order_eject,
    input logic [1:0] eject_tag,
    input logic [1:0] first_mark,
    input logic [1:0] second_mark,
    input logic       ring_empty,

    // Lemmas of the order and three-stop credit proofs
    input logic lemma_ready,
    input logic lemma_quiet,
    input logic lemma_pointers,
    input logic lemma_occupied,
    input logic lemma_head,
    input logic lemma_sending,
    input logic lemma_header_marks,
    input logic lemma_frame,
    input logic lemma_tag_place,
    input logic lemma_tag_count,
    input logic lemma_tag_order,
    input logic lemma_marks,

    // Datapath clock gates, by stop
    input logic [STOPS-1:0] gate_enable,
    input logic [STOPS-1:0] gated_write
);

  localparam int CLASS_SLOTS[NUM_CLASSES] = '{REQ_SLOTS, SNP_SLOTS, RSP_SLOTS};
  localparam logic [1:0] TAG_FIRST = 2'd1;
  localparam logic [1:0] TAG_SECOND = 2'd2;
  localparam logic [1:0] MARK_SENT = 2'd1;
  localparam logic [1:0] MARK_DELIVERED = 2'd2;

  for (genvar s = 0; s < STOPS; s++) begin : g_stop
    for (genvar side = 0; side < SIDES; side++) begin : g_side
      for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
        credit_loop :
        assert property (@(posedge clk) disable iff (ring_reset)
            loop_exists[s][side] |->
            loop_total[s][side][c] <= TOTAL_BITS'(CLASS_SLOTS[c]))
        else
          $error(
              "stop %0d side %0d class %0d credit loop holds %0d",
              s,
              side,
              c,
              loop_total[s][side][c]
          );

        credit_range :
        assert property (@(posedge clk) disable iff (ring_reset)
            credit_count[s][side][c] <= COUNT_BITS'(CLASS_SLOTS[c]))
        else
          $error(
              "stop %0d side %0d class %0d holds %0d credits", s, side, c, credit_count[s][side][c]
          );

        spend_held :
        assert property (@(posedge clk) disable iff (ring_reset)
            spend[s][side][c] |-> (credit_count[s][side][c] != '0) || credit_in[s][side][c])
        else $error("stop %0d side %0d class %0d sent a header without a credit", s, side, c);

        header_room :
        assert property (@(posedge clk) disable iff (ring_reset)
            buffer_header[s][side][c] |->
            buffer_count[s][side][c] != COUNT_BITS'(CLASS_SLOTS[c]))
        else $error("stop %0d side %0d class %0d header written to a full buffer", s, side, c);

        commit_room :
        assert property (@(posedge clk) disable iff (ring_reset)
            buffer_commit[s][side][c] && !buffer_pop[s][side][c] |->
            buffer_count[s][side][c] != COUNT_BITS'(CLASS_SLOTS[c]))
        else $error("stop %0d side %0d class %0d message committed to a full buffer", s, side, c);
      end

      framed :
      assert property (@(posedge clk) disable iff (ring_reset)
          flit_valid_q[s][side] && link_up[s][side] |->
          (input_header[s][side] ? accept_header[s][side] : data_flit[s][side]))
      else $error("stop %0d side %0d flit not taken as it was sent", s, side);
    end
  end

  for (genvar s = 0; s < STOPS; s++) begin : g_gate
    gate_covers_writes :
    assert property (@(posedge clk) disable iff (ring_reset) gated_write[s] |-> gate_enable[s])
    else $error("stop %0d writes behind a closed clock gate", s);
  end

  first_once :
  assert property (@(posedge clk) disable iff (ring_reset)
      order_eject && (eject_tag == TAG_FIRST) |-> first_mark == MARK_SENT)
  else $error("first marked message left the eject port twice or unsent");

  // A marked message is somewhere on the ring until it leaves
  marked_held :
  assert property (@(posedge clk) disable iff (ring_reset)
      ring_empty |-> (first_mark != MARK_SENT) && (second_mark != MARK_SENT))
  else $error("marked message lost");

  second_after_first :
  assert property (@(posedge clk) disable iff (ring_reset)
      order_eject && (eject_tag == TAG_SECOND) |->
      (first_mark == MARK_DELIVERED) && (second_mark == MARK_SENT))
  else $error("second marked message left ahead of the first");

  // Lemmas of the order and three-stop credit proofs
  ready_lemma :
  assert property (@(posedge clk) disable iff (ring_reset) lemma_ready)
  else $error("ready counters or neighbour ready out of step");

  quiet_lemma :
  assert property (@(posedge clk) disable iff (ring_reset) lemma_quiet)
  else $error("link that is not up holds a flit, a message or a credit");

  pointers_lemma :
  assert property (@(posedge clk) disable iff (ring_reset) lemma_pointers)
  else $error("buffer or queue pointers disagree with the count");

  occupied_lemma :
  assert property (@(posedge clk) disable iff (ring_reset) lemma_occupied)
  else $error("occupied slots differ from committed and assembling messages");

  head_lemma :
  assert property (@(posedge clk) disable iff (ring_reset) lemma_head)
  else $error("staged head out of step with its slot");

  sending_lemma :
  assert property (@(posedge clk) disable iff (ring_reset) lemma_sending)
  else $error("output sends data without a queued injection");

  header_marks_lemma :
  assert property (@(posedge clk) disable iff (ring_reset) lemma_header_marks)
  else $error("header mark on an empty stage");

  frame_lemma :
  assert property (@(posedge clk) disable iff (ring_reset) lemma_frame)
  else $error("flits in flight do not frame the receiver's message");

  tag_place_lemma :
  assert property (@(posedge clk) disable iff (ring_reset) lemma_tag_place)
  else $error("marked header off the ordered stream's path");

  tag_count_lemma :
  assert property (@(posedge clk) disable iff (ring_reset) lemma_tag_count)
  else $error("marked header held other than once while sent");

  tag_order_lemma :
  assert property (@(posedge clk) disable iff (ring_reset) lemma_tag_order)
  else $error("second marked header ahead of the first");

  marks_lemma :
  assert property (@(posedge clk) disable iff (ring_reset) lemma_marks)
  else $error("mark or stream registers out of range");

endmodule

bind sp_ring_formal sp_ring_formal_checker #(
    .STOPS    (STOPS),
    .REQ_SLOTS(REQ_SLOTS),
    .SNP_SLOTS(SNP_SLOTS),
    .RSP_SLOTS(RSP_SLOTS)
) u_sp_ring_formal_checker (
    .clk               (clk),
    .ring_reset        (ring_reset),
    .loop_exists       (loop_exists),
    .loop_total        (loop_total),
    .credit_count      (credit_count),
    .credit_in         (credit_in),
    .spend             (spend),
    .flit_valid_q      (flit_valid_q),
    .link_up           (link_up),
    .input_header      (input_header),
    .accept_header     (accept_header),
    .data_flit         (data_flit),
    .buffer_count      (buffer_count),
    .buffer_header     (buffer_header),
    .buffer_commit     (buffer_commit),
    .buffer_pop        (buffer_pop),
    .order_eject       (order_eject),
    .eject_tag         (eject_tag),
    .first_mark        (first_mark),
    .second_mark       (second_mark),
    .ring_empty        (ring_empty),
    .lemma_ready       (lemma_ready),
    .lemma_quiet       (lemma_quiet),
    .lemma_pointers    (lemma_pointers),
    .lemma_occupied    (lemma_occupied),
    .lemma_head        (lemma_head),
    .lemma_sending     (lemma_sending),
    .lemma_header_marks(lemma_header_marks),
    .lemma_frame       (lemma_frame),
    .lemma_tag_place   (lemma_tag_place),
    .lemma_tag_count   (lemma_tag_count),
    .lemma_tag_order   (lemma_tag_order),
    .lemma_marks       (lemma_marks),
    .gate_enable       (gate_enable),
    .gated_write       (gated_write)
);
