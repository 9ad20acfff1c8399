// Ring output harness

module sp_output_formal
  import sp_pkg::*;
#(
    parameter int REQ_SLOTS = 2,
    parameter int SNP_SLOTS = 2,
    parameter int RSP_SLOTS = 2,

    // Longest gap between two credits of a class while any of its slots is away
    parameter int CREDIT_GAP = 4,

    // Longest wait of an injection at the head of its queue
    parameter int INJECT_BOUND = 33
) (
    input logic clk,

    // Reset and link state, held to the bound's conditions in its task
    input logic reset_request,
    input logic link_up,

    // Credits from downstream, passing messages and injections
    input logic     [NUM_CLASSES-1:0] credit_offer,
    input logic     [NUM_CLASSES-1:0] pass_valid,
    input msg_hdr_t [NUM_CLASSES-1:0] pass_hdr,
    input logic     [NUM_CLASSES-1:0] pass_waiting,
    input logic     [NUM_CLASSES-1:0] inject_valid,
    input msg_hdr_t [NUM_CLASSES-1:0] inject_hdr,
    input logic     [NUM_CLASSES-1:0] credit_return,

    output logic [NUM_CLASSES-1:0] inject_ready,
    output logic [NUM_CLASSES-1:0] pass_pop
);

  localparam int CLASS_SLOTS[NUM_CLASSES] = '{REQ_SLOTS, SNP_SLOTS, RSP_SLOTS};
  localparam int MAX_SLOTS = (REQ_SLOTS > SNP_SLOTS) ?
      ((REQ_SLOTS > RSP_SLOTS) ? REQ_SLOTS : RSP_SLOTS) :
      ((SNP_SLOTS > RSP_SLOTS) ? SNP_SLOTS : RSP_SLOTS);
  localparam int COUNT_BITS = $clog2(MAX_SLOTS + 1);
  localparam int PATIENCE = 16;
  localparam int AGE_BITS = $clog2(INJECT_BOUND + 2);
  localparam int GAP_BITS = $clog2(CREDIT_GAP + 2);

  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [AGE_BITS-1:0] age_t;
  typedef logic [GAP_BITS-1:0] gap_t;

  // Reset in the first cycle and whenever asked
  logic rst;

`ifdef FORMAL
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst = reset_request || !started;
`else
  assign rst = reset_request;
`endif

  // Credits arrive only for slots the sender does not hold, as the credit
  // loop proof shows of the real downstream stop
  count_t [NUM_CLASSES-1:0] credit_count;
  logic   [NUM_CLASSES-1:0] credit_in;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_credit_in
    assign credit_in[c] = credit_offer[c] && link_up &&
        (credit_count[c] != count_t'(CLASS_SLOTS[c]));
  end

  sp_link_if link_out ();

  logic busy;

  sp_ring_output #(
      .REQ_SLOTS(REQ_SLOTS),
      .SNP_SLOTS(SNP_SLOTS),
      .RSP_SLOTS(RSP_SLOTS)
  ) u_output (
      .clk          (clk),
      .gated_clk    (clk),
      .rst          (rst),
      .ready_out    (1'b1),
      .link_up      (link_up),
      .credit_in    (credit_in),
      .pass_valid   (pass_valid),
      .pass_hdr     (pass_hdr),
      .pass_data    ('0),
      .pass_pop     (pass_pop),
      .pass_waiting (pass_waiting),
      .inject_valid (inject_valid),
      .inject_ready (inject_ready),
      .inject_hdr   (inject_hdr),
      .inject_data  ('0),
      .credit_return(credit_return),
      .link_out     (link_out),
      .busy         (busy)
  );

  // Output state read by the properties
  logic       [NUM_CLASSES-1:0] queue_valid;
  logic                         sending;
  logic                         sending_inject;
  msg_class_e                   sending_class;
  logic                         pick_pass;
  logic                         pick_inject;
  logic       [NUM_CLASSES-1:0] pick_grant;

  assign credit_count   = u_output.credit_count;
  assign queue_valid    = u_output.queue_valid;
  assign sending        = u_output.sending;
  assign sending_inject = u_output.sending_inject;
  assign sending_class  = u_output.sending_class;
  assign pick_pass      = u_output.pick_pass;
  assign pick_inject    = u_output.pick_inject;
  assign pick_grant     = u_output.pick_grant;

  // Headers picked this cycle, by source
  logic [NUM_CLASSES-1:0] pass_header;
  logic [NUM_CLASSES-1:0] inject_header;

  assign pass_header   = pick_pass ? pick_grant : '0;
  assign inject_header = pick_inject ? pick_grant : '0;

  // Credits for a passing message and for an injection
  logic [NUM_CLASSES-1:0] one_credit;
  logic [NUM_CLASSES-1:0] two_credits;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_credits
    assign one_credit[c] = link_up && ((credit_count[c] != '0) || credit_in[c]);
    assign two_credits[c] = link_up && ((credit_count[c] >= count_t'(2)) ||
        ((credit_count[c] == count_t'(1)) && credit_in[c]));
  end

  // Count the cycles each queue head waits, once for the starvation rule
  // and once for the bound
  logic [NUM_CLASSES-1:0] head_served;
  logic [NUM_CLASSES-1:0] patient;
  age_t [NUM_CLASSES-1:0] head_age;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_wait
    logic [4:0] waited;

    assign head_served[c] = inject_header[c] ||
        (sending && sending_inject && (sending_class == msg_class_e'(c)));
    assign patient[c] = (waited == 5'(PATIENCE));

    always_ff @(posedge clk) begin
      if (rst || !queue_valid[c] || head_served[c]) begin
        waited      <= '0;
        head_age[c] <= '0;
      end else begin
        if (!patient[c]) begin
          waited <= waited + 1'b1;
        end
        if (head_age[c] != age_t'(INJECT_BOUND + 1)) begin
          head_age[c] <= head_age[c] + 1'b1;
        end
      end
    end
  end

  // Messages that may take the next boundary, by group
  logic [NUM_CLASSES-1:0] pass_may_go;
  logic [NUM_CLASSES-1:0] waited_may_go;
  logic [NUM_CLASSES-1:0] inject_may_go;

  assign pass_may_go   = pass_valid & one_credit & ~patient;
  assign waited_may_go = queue_valid & two_credits & patient;
  assign inject_may_go = queue_valid & two_credits & ~pass_waiting;

  // Cycles since the last credit of each class while any of its slots is away
  gap_t [NUM_CLASSES-1:0] credit_gap;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_gap
    always_ff @(posedge clk) begin
      if (rst || credit_in[c] || (credit_count[c] == count_t'(CLASS_SLOTS[c]))) begin
        credit_gap[c] <= '0;
      end else if (credit_gap[c] != gap_t'(CREDIT_GAP + 1)) begin
        credit_gap[c] <= credit_gap[c] + 1'b1;
      end
    end
  end

  // The bound holds only while the link stays up
  logic link_was_down;

  always_ff @(posedge clk) begin
    if (rst) begin
      link_was_down <= 1'b0;
    end else if (!link_up) begin
      link_was_down <= 1'b1;
    end
  end

`ifdef FORMAL
`ifdef CHECK_BOUND
  // Hold the link up after the first reset, and let the downstream stop
  // return a credit within the gap
  always @(posedge clk) begin
    assume (!reset_request);
    assume (link_up);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if ((credit_gap[c] == gap_t'(CREDIT_GAP)) &&
          (credit_count[c] != count_t'(CLASS_SLOTS[c]))) begin
        assume (credit_offer[c]);
      end
    end
  end
`endif

  // Properties
  always @(posedge clk) begin
    if (!rst) begin
`ifdef CHECK_PRIORITY
      // A message on the ring goes ahead of an injection, unless one waited
      if (inject_header != '0) begin
        assert ((waited_may_go != '0) || (pass_may_go == '0));
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (inject_header[c] && !patient[c]) begin
          assert (!pass_waiting[c]);
        end
        if (pass_header[c]) begin
          assert (!patient[c]);
        end
      end
      if (!sending && ((pass_may_go | waited_may_go | inject_may_go) != '0)) begin
        assert (pick_pass || pick_inject);
      end
`endif
`ifdef CHECK_BOUND
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!link_was_down) begin
          assert (head_age[c] <= age_t'(INJECT_BOUND));
        end
      end
`endif
    end
  end
`endif

endmodule
