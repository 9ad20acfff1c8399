// Engine port checker

module sp_bank_engine_port_checker
  import sp_pkg::*;
  import sp_bank_pkg::*;
(
    input logic                            clk,
    input logic                            rst,
    input logic                            done_valid,
    input logic [$clog2(DONE_DEPTH+1)-1:0] outstanding,
    input logic                            victim_load_valid,
    input logic                            victim_free
);

  // The outstanding limit leaves room for every done
  bounded :
  assert property (@(posedge clk) disable iff (rst) int'(outstanding) <= DONE_DEPTH)
  else $error("more engine requests outstanding than done slots");

  done_expected :
  assert property (@(posedge clk) disable iff (rst) done_valid |-> outstanding != '0)
  else $error("engine done with no request outstanding");

  victim_room :
  assert property (@(posedge clk) disable iff (rst) victim_load_valid |-> victim_free)
  else $error("victim data loaded into a full victim register");

endmodule

`ifndef SYNTHESIS
bind sp_bank_engine_port sp_bank_engine_port_checker u_sp_bank_engine_port_checker (
    .clk              (clk),
    .rst              (rst),
    .done_valid       (engine.done_valid),
    .outstanding      (outstanding),
    .victim_load_valid(victim_load_valid),
    .victim_free      (victim_free)
);
`endif
