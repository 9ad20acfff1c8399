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

    // Fallback eviction candidate
    input  line_addr_t candidate_addr,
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
    candidate_reserved = 1'b0;
    for (int i = 0; i < NUM_AGENTS; i++) begin
      same_line[i] = valid[i] && (entries[i].addr == addr);
      count = count + ($clog2(NUM_AGENTS) + 1)'(valid[i]);
      if (valid[i] && entries[i].addr == candidate_addr) begin
        candidate_reserved = 1'b1;
      end
    end
  end

  assign agent_valid = valid[agent];
  assign mine = valid[agent] && (entries[agent].addr == addr) && (entries[agent].txn == txn);
  assign blocked = mine ? !oldest[agent] : (|same_line);

endmodule
