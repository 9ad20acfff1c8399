// Snoop responder probe

module sp_top_snoop_probe
  import sp_pkg::*;
  import sp_top_tb_pkg::*;
(
    input logic            clk,
    input logic            rst,
          sp_msg_if.sink   snoop_in,
          sp_msg_if.source snoop_rsp
);

  // Log every snoop taken and every answer sent, while a test asks for it
  always @(posedge clk) begin
    if (!rst && responder_log_on) begin
      if (snoop_in.valid === 1'b1 && snoop_in.ready === 1'b1)
        responder_log.push_back('{cycle: cycle, answer: 0, header: snoop_in.hdr});
      if (snoop_rsp.valid === 1'b1 && snoop_rsp.ready === 1'b1)
        responder_log.push_back('{cycle: cycle, answer: 1, header: snoop_rsp.hdr});
    end
  end

endmodule

bind sp_snoop_responder sp_top_snoop_probe u_snoop_probe (
    .clk      (clk),
    .rst      (rst),
    .snoop_in (snoop_in),
    .snoop_rsp(snoop_rsp)
);
