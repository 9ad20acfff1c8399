// Coherence engine snoop issue for one core

module sp_engine_issue
  import sp_pkg::*;
#(
    parameter int ENTRIES = 16
) (
    input logic clk,
    input logic rst,

    // Entries with a snoop for this core still to send
    input  logic         [ENTRIES-1:0] candidate,
    input  core_snp_op_e [ENTRIES-1:0] entry_op,
    input  line_addr_t   [ENTRIES-1:0] entry_addr,
    output logic         [ENTRIES-1:0] take,

    // Snoop channel of the core
    output logic         snoop_valid,
    input  logic         snoop_ready,
    output core_snp_op_e snoop_op,
    output line_addr_t   snoop_addr,
    output core_snp_id_t snoop_id
);

  logic               load;
  logic [ENTRIES-1:0] grant;

  // Refill the output register when it is empty or being taken
  assign load = (!snoop_valid || snoop_ready) && (|candidate);

  sp_rr_arb #(
      .N(ENTRIES)
  ) u_arb (
      .clk    (clk),
      .rst    (rst),
      .request(candidate),
      .accept (load),
      .grant  (grant)
  );

  assign take = load ? grant : '0;

  // Select the granted entry
  core_snp_op_e selected_op;
  line_addr_t   selected_addr;
  core_snp_id_t selected_id;

  always_comb begin
    selected_op   = CORE_SNP_SHARED;
    selected_addr = '0;
    selected_id   = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (grant[e]) begin
        selected_op   = entry_op[e];
        selected_addr = selected_addr | entry_addr[e];
        selected_id   = selected_id | core_snp_id_t'(e);
      end
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (rst) begin
      snoop_valid <= 1'b0;
    end else if (load) begin
      snoop_valid <= 1'b1;
    end else if (snoop_ready) begin
      snoop_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      snoop_op   <= selected_op;
      snoop_addr <= selected_addr;
      snoop_id   <= selected_id;
    end
  end

endmodule
