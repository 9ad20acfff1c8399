// Reservation table, one entry per requester agent

module sp_home_resv
  import sp_pkg::*;
  import sp_home_pkg::*;
(
    input logic clk,
    input logic rst,

    // Lookup for the request in the decision stage
    input agent_id_t  agent,
    input txn_t       txn,
    input line_addr_t addr,

    output logic                        mine,
    output logic                        blocked,
    output logic                        agent_valid,
    output logic [$clog2(NUM_AGENTS):0] count,

    // Both eviction candidates in stage two, and the choice between them in the decision stage
    input  logic       candidate_load,
    input  line_addr_t first_candidate,
    input  line_addr_t second_candidate,
    input  logic       use_second,
    output logic       candidate_reserved,

    input logic take,
    input logic release_valid
);

  typedef struct packed {
    line_addr_t addr;
    txn_t       txn;
  } resv_t;

  resv_t [NUM_AGENTS-1:0] entries;
  logic  [NUM_AGENTS-1:0] valid;
  logic  [NUM_AGENTS-1:0] same_line;
  logic  [NUM_AGENTS-1:0] insert;
  logic  [NUM_AGENTS-1:0] oldest;
  logic  [NUM_AGENTS-1:0] agent_bit;
  logic  [NUM_AGENTS-1:0] first_reserved;
  logic  [NUM_AGENTS-1:0] second_reserved;
  logic  [NUM_AGENTS-1:0] first_reserved_next;
  logic  [NUM_AGENTS-1:0] second_reserved_next;

  assign agent_bit = NUM_AGENTS'(1) << agent;
  assign insert = take ? agent_bit : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid <= '0;
    end else begin
      if (take) begin
        valid[agent] <= 1'b1;
      end
      if (release_valid) begin
        valid[agent] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      entries[agent].addr <= addr;
      entries[agent].txn  <= txn;
    end
  end

  // Age order among reservations of one line
  sp_age_matrix #(
      .N(NUM_AGENTS)
  ) u_age (
      .clk    (clk),
      .rst    (rst),
      .insert (insert),
      .request(same_line),
      .oldest (oldest)
  );

  always_comb begin
    count = '0;
    for (int i = 0; i < NUM_AGENTS; i++) begin
      same_line[i] = valid[i] && (entries[i].addr == addr);
      count = count + ($clog2(NUM_AGENTS) + 1)'(valid[i]);
      first_reserved_next[i] = insert[i] ? (addr == first_candidate) :
          (valid[i] && entries[i].addr == first_candidate);
      second_reserved_next[i] = insert[i] ? (addr == second_candidate) :
          (valid[i] && entries[i].addr == second_candidate);
    end
  end

  // Match the candidates a stage early, with the entry taken in that cycle in place of the old
  // one. A reservation released before the decision is masked by its valid bit there.
  always_ff @(posedge clk) begin
    if (candidate_load) begin
      first_reserved  <= first_reserved_next;
      second_reserved <= second_reserved_next;
    end
  end

  assign candidate_reserved = |((use_second ? second_reserved : first_reserved) & valid);

  assign agent_valid = valid[agent];
  assign mine = valid[agent] && (entries[agent].addr == addr) && (entries[agent].txn == txn);
  assign blocked = mine ? !oldest[agent] : (|same_line);

endmodule
