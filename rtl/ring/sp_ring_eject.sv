// Ring stop eject port of one class

module sp_ring_eject
  import sp_pkg::*;
#(
    parameter int LINKS = 2
) (
    input logic clk,
    input logic rst,

    // Complete messages for this node, one per input link
    input  logic       [LINKS-1:0] candidate_valid,
    input  msg_hdr_t   [LINKS-1:0] candidate_hdr,
    input  line_data_t [LINKS-1:0] candidate_data,
    output logic       [LINKS-1:0] candidate_pop,

    sp_msg_if.source eject
);

  logic [LINKS-1:0] request;
  logic [LINKS-1:0] grant;
  logic [LINKS-1:0] held_grant;
  logic             held;
  logic             transfer;

  // Keep the offered message until the router takes it
  assign request = held ? (held_grant & candidate_valid) : candidate_valid;

  sp_rr_arb #(
      .N(LINKS)
  ) u_arb (
      .clk    (clk),
      .rst    (rst),
      .request(request),
      .accept (eject.ready),
      .grant  (grant)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      held       <= 1'b0;
      held_grant <= '0;
    end else begin
      held       <= eject.valid && !eject.ready;
      held_grant <= grant;
    end
  end

  always_comb begin
    eject.hdr  = '0;
    eject.data = '0;
    for (int link = 0; link < LINKS; link++) begin
      if (grant[link]) begin
        eject.hdr  = candidate_hdr[link];
        eject.data = candidate_data[link];
      end
    end
  end

  assign eject.valid   = (grant != '0) && !rst;
  assign transfer      = eject.valid && eject.ready;
  assign candidate_pop = transfer ? grant : '0;

endmodule
