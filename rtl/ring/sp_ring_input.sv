// Ring stop input link

module sp_ring_input
  import sp_pkg::*;
#(
    parameter int REQ_SLOTS = 8,
    parameter int SNP_SLOTS = 4,
    parameter int RSP_SLOTS = 12
) (
    input logic clk,
    input logic gated_clk,
    input logic rst,
    input logic stop_ready,
    input node_id_t node_id,

    sp_link_if.in link_in,

    // Registered link controls
    output logic                   link_up,
    output logic [NUM_CLASSES-1:0] credit_in,
    output logic                   wake_seen,

    // Oldest complete message of each class
    output logic       [NUM_CLASSES-1:0] head_valid,
    output msg_hdr_t   [NUM_CLASSES-1:0] head_hdr,
    output line_data_t [NUM_CLASSES-1:0] head_data,
    input  logic       [NUM_CLASSES-1:0] pop,

    // Complete messages of each class that pass on, anywhere in the buffer
    output logic [NUM_CLASSES-1:0] pass_waiting,

    // Slots handed back to the neighbour this cycle
    output logic [NUM_CLASSES-1:0] credit_return,

    output logic busy
);

  localparam int CLASS_SLOTS[NUM_CLASSES] = '{REQ_SLOTS, SNP_SLOTS, RSP_SLOTS};
  localparam int MAX_SLOTS = (REQ_SLOTS > SNP_SLOTS) ?
      ((REQ_SLOTS > RSP_SLOTS) ? REQ_SLOTS : RSP_SLOTS) :
      ((SNP_SLOTS > RSP_SLOTS) ? SNP_SLOTS : RSP_SLOTS);
  localparam int SLOT_COUNT_BITS = $clog2(MAX_SLOTS + 1);

  typedef logic [SLOT_COUNT_BITS-1:0] slot_count_t;

  // Register the link inputs
  logic                         flit_valid_q;
  msg_class_e                   flit_class_q;
  logic                         flit_last_q;
  flit_t                        flit_q;
  logic                         neighbour_ready_q;
  logic       [NUM_CLASSES-1:0] credit_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      flit_valid_q      <= 1'b0;
      flit_class_q      <= CLASS_REQ;
      flit_last_q       <= 1'b0;
      neighbour_ready_q <= 1'b0;
      credit_q          <= '0;
      wake_seen         <= 1'b0;
    end else begin
      flit_valid_q      <= link_in.valid;
      flit_class_q      <= link_in.flit_class;
      flit_last_q       <= link_in.last;
      neighbour_ready_q <= link_in.ready;
      credit_q          <= link_in.credit;
      wake_seen         <= link_in.wake;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (link_in.valid) begin
      flit_q <= link_in.flit;
    end
  end

  assign link_up   = stop_ready && neighbour_ready_q;
  assign credit_in = credit_q;

  // Message assembly state
  logic                          assembling;
  logic                          discarding;
  msg_class_e                    assembly_class;
  logic                          assembly_high;
  logic                          assembly_passes;

  // Slot accounting
  slot_count_t [NUM_CLASSES-1:0] occupied;
  slot_count_t [NUM_CLASSES-1:0] granted;
  slot_count_t [NUM_CLASSES-1:0] owed;
  logic        [NUM_CLASSES-1:0] granted_any;

  // Classify the flit in the input register
  logic                          flit_in;
  logic                          header_flit;
  logic                          accept_header;
  logic                          data_flit;
  logic                          abort_partial;

  assign flit_in       = flit_valid_q && link_up;
  assign header_flit   = flit_in && !assembling && !discarding;
  assign accept_header = header_flit && granted_any[flit_class_q];
  assign data_flit     = flit_in && assembling;
  assign abort_partial = assembling && !link_up;

  msg_hdr_t flit_hdr;
  logic     header_passes;

  assign flit_hdr      = flit_q[HDR_BITS-1:0];
  assign header_passes = (flit_hdr.dst_node != node_id);

  // Stage the flits of the message being assembled
  msg_hdr_t   staged_hdr;
  beat_data_t staged_low;
  beat_data_t staged_high;
  msg_hdr_t   commit_hdr;
  line_data_t commit_data;
  line_data_t staged_data;

  always_ff @(posedge gated_clk) begin
    if (accept_header) begin
      staged_hdr <= flit_hdr;
    end
    if (data_flit && !assembly_high) begin
      staged_low <= flit_q;
    end
    if ((data_flit && assembly_high) || (accept_header && flit_last_q)) begin
      staged_high <= flit_q;
    end
  end

  // Write the whole message into its slot with its last flit. A header-only message loads its
  // header into the high half as well, so that its unused data is the same in the stage and the
  // slot and an ejection held by the router stays unchanged.
  assign commit_hdr  = assembling ? staged_hdr : flit_hdr;
  assign commit_data = {flit_q, staged_low};
  assign staged_data = {staged_high, staged_low};

  always_ff @(posedge clk) begin
    if (rst) begin
      assembling      <= 1'b0;
      discarding      <= 1'b0;
      assembly_class  <= CLASS_REQ;
      assembly_high   <= 1'b0;
      assembly_passes <= 1'b0;
    end else if (!link_up) begin
      assembling <= 1'b0;
      discarding <= 1'b0;
    end else if (flit_valid_q) begin
      if (assembling) begin
        assembling    <= !flit_last_q;
        assembly_high <= 1'b1;
      end else if (discarding) begin
        discarding <= !flit_last_q;
      end else if (accept_header) begin
        assembling      <= !flit_last_q;
        assembly_class  <= flit_class_q;
        assembly_high   <= 1'b0;
        assembly_passes <= header_passes;
      end else begin
        discarding <= !flit_last_q;
      end
    end
  end

  // Keep slots and return credits per class
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    localparam slot_count_t SLOTS = slot_count_t'(CLASS_SLOTS[c]);

    logic        header_here;
    logic        data_here;
    logic        abort_here;
    logic        commit;
    slot_count_t occupied_add;
    slot_count_t occupied_sub;
    slot_count_t granted_add;
    slot_count_t granted_sub;
    slot_count_t passing;
    logic        commit_passes;
    logic        pop_passes;

    assign header_here = accept_header && (flit_class_q == msg_class_e'(c));
    assign data_here   = data_flit && (assembly_class == msg_class_e'(c));
    assign commit      = (header_here || data_here) && flit_last_q;

    sp_ring_buffer #(
        .SLOTS(CLASS_SLOTS[c])
    ) u_buffer (
        .clk        (clk),
        .gated_clk  (gated_clk),
        .rst        (rst),
        .commit     (commit),
        .commit_hdr (commit_hdr),
        .commit_data(commit_data),
        .staged_hdr (staged_hdr),
        .staged_data(staged_data),
        .pop        (pop[c]),
        .head_valid (head_valid[c]),
        .head_hdr   (head_hdr[c]),
        .head_data  (head_data[c])
    );

    // Count complete messages that pass on, so that an injection can wait
    // for one queued behind a message for this node
    assign commit_passes = commit && (header_here ? header_passes : assembly_passes);
    assign pop_passes = pop[c] && (head_hdr[c].dst_node != node_id);
    assign pass_waiting[c] = (passing != '0);

    always_ff @(posedge clk) begin
      if (rst) begin
        passing <= '0;
      end else begin
        passing <= passing + slot_count_t'(commit_passes) - slot_count_t'(pop_passes);
      end
    end

    // Free slots not yet returned
    assign owed[c] = SLOTS - occupied[c] - granted[c];
    assign granted_any[c] = (granted[c] != '0);

    // A slot freed this cycle is returned at once to save a cycle of loop delay
    assign credit_return[c] = link_up && ((owed[c] != '0) || pop[c]);

    assign abort_here = abort_partial && (assembly_class == msg_class_e'(c));
    assign occupied_add = slot_count_t'(header_here);
    assign occupied_sub = slot_count_t'(pop[c]) + slot_count_t'(abort_here);
    assign granted_add = slot_count_t'(credit_return[c]);
    assign granted_sub = slot_count_t'(header_here);

    always_ff @(posedge clk) begin
      if (rst) begin
        occupied[c] <= '0;
        granted[c]  <= '0;
      end else begin
        occupied[c] <= occupied[c] + occupied_add - occupied_sub;
        granted[c]  <= link_up ? granted[c] + granted_add - granted_sub : '0;
      end
    end
  end

  assign busy = flit_valid_q || assembling || (occupied != '0);

endmodule
