// Response crossbar checker

module sp_rsp_xbar_checker
  import sp_pkg::*;
#(
    parameter int NUM_BANKS = FULL_BANKS
) (
    input logic                                clk,
    input logic                                rst,
    input logic [NUM_CORES-1:0]                take_room,
    input logic [NUM_CORES-1:0]                take_valid,
    input logic [NUM_CORES-1:0]                core_accepted,
    input logic [NUM_BANKS-1:0][NUM_CORES-1:0] holds,
    input logic [NUM_BANKS-1:0][NUM_CORES-1:0] bank_grant,
    input logic [NUM_CORES-1:0][NUM_BANKS-1:0] core_grant
);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
    one_line_per_bank :
    assert property (@(posedge clk) disable iff (rst) $onehot0(bank_grant[b]))
    else $error("bank %0d sent two lines in one cycle", b);
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_core
    one_bank_per_core :
    assert property (@(posedge clk) disable iff (rst) $onehot0(core_grant[c]))
    else $error("core %0d picked two banks", c);

    grant_into_room :
    assert property (@(posedge clk) disable iff (rst) core_accepted[c] |-> take_room[c])
    else $error("core %0d was granted a line without room", c);

    take_after_grant :
    assert property (@(posedge clk) disable iff (rst) core_accepted[c] |=> take_valid[c])
    else $error("core %0d was granted a line that did not arrive", c);

    take_only_granted :
    assert property (@(posedge clk) disable iff (rst) !core_accepted[c] |=> !take_valid[c])
    else $error("core %0d took a line it was not granted", c);

    // A core with room and a waiting line is granted a line within a bound
    for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_pair
      no_starvation :
      assert property (@(posedge clk) disable iff (rst)
          holds[b][c] && take_room[c] |-> ##[0:2*NUM_CORES] core_accepted[c] || !take_room[c])
      else $error("core %0d waited too long for a line from bank %0d", c, b);
    end
  end

endmodule

`ifndef SYNTHESIS
bind sp_rsp_xbar sp_rsp_xbar_checker #(.NUM_BANKS(NUM_BANKS)) u_sp_rsp_xbar_checker (.*);
`endif
