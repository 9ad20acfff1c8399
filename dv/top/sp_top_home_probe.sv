// Home answer probe

module sp_top_home_probe
  import sp_pkg::*;
  import sp_top_tb_pkg::*;
(
    input logic            clk,
    input logic            rst,
          sp_msg_if.source rsp_out
);

  // Order each I/O write at its Comp, because the home serializes the line there and the Comps of
  // two ports can reach them in either order
  always @(posedge clk) begin
    if (!rst && rsp_out.valid === 1'b1 && rsp_out.ready === 1'b1 &&
        rsp_out.hdr.msg_type == MSG_COMP && rsp_out.hdr.requester.io && !rsp_out.hdr.error &&
        ref_model != null)
      ref_model.io_write_comp(int'(rsp_out.hdr.requester.node), rsp_out.hdr.addr);
  end

endmodule

bind sp_home_agent sp_top_home_probe u_home_probe (
    .clk    (clk),
    .rst    (rst),
    .rsp_out(rsp_out)
);
