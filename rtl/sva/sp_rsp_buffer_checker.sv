// Bank output buffer checker

module sp_rsp_buffer_checker
  import sp_pkg::*;
#(
    parameter int SLOTS = 4
) (
    input logic                            clk,
    input logic                            rst,
    input logic                            in_valid,
    input logic                            in_ready,
    input core_id_t                        in_core,
    input core_txn_t                       in_txn,
    input core_fill_kind_e                 in_kind,
    input line_data_t                      in_data,
    input logic            [NUM_CORES-1:0] holds,
    input logic                            send_valid,
    input core_id_t                        send_core,
    input logic            [    SLOTS-1:0] busy,
    input logic            [    SLOTS-1:0] write_slot,
    input logic            [    SLOTS-1:0] send_slot
);

  // The bank holds a finished line until the buffer takes it
  bank_line_held :
  assert property (@(posedge clk) disable iff (rst) in_valid && !in_ready |=> in_valid && $stable(
      in_core
  ) && $stable(
      in_txn
  ) && $stable(
      in_kind
  ) && $stable(
      in_data
  ))
  else $error("bank withdrew a finished line");

  write_free_slot :
  assert property (@(posedge clk) disable iff (rst) (write_slot & busy) == '0)
  else $error("line written over a busy slot");

  send_held_line :
  assert property (@(posedge clk) disable iff (rst) send_valid |-> holds[send_core] && $onehot(
      send_slot
  ) && (send_slot & busy) == send_slot)
  else $error("line sent for a core the buffer holds nothing for");

  ready_when_free :
  assert property (@(posedge clk) disable iff (rst) in_ready == (busy != '1))
  else $error("buffer ready does not match its free slots");

endmodule

`ifndef SYNTHESIS
bind sp_rsp_buffer sp_rsp_buffer_checker #(.SLOTS(SLOTS)) u_sp_rsp_buffer_checker (.*);
`endif
