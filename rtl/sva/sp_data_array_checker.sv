// Data array checker

module sp_data_array_checker
  import sp_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL
) (
    input logic                             clk,
    input logic                             gated_clk,
    input logic                             rst,
    input logic                             request_valid,
    input logic                             request_write,
    input logic    [ $clog2(FULL_SETS)-1:0] request_set,
    input logic    [$clog2(WAY_GROUPS)-1:0] request_group,
    input logic                             read_valid,
    input poison_t                          read_poison,
    input logic                             read_corrected,
    input logic                             read_uncorrected,
    input logic    [        WAY_GROUPS-1:0] group_sleep,
    input logic    [        WAY_GROUPS-1:0] macro_sleep,
    input logic                             shutdown
);

  localparam int SETS = cfg_sets(SIZE);

  // Accesses only to awake groups and existing sets
  no_access_asleep :
  assert property (@(posedge gated_clk) disable iff (rst)
      request_valid |-> !group_sleep[request_group] && !shutdown)
  else $error("data array access to way group %0d while asleep", request_group);

  set_in_range :
  assert property (@(posedge gated_clk) disable iff (rst) request_valid |-> int'(request_set) < SETS)
  else $error("data array set %0d out of range", request_set);

  // Macro sleep a cycle after group_sleep, with or without the gated clock
  logic [WAY_GROUPS-1:0] sleep_requested;
  logic                  sleep_armed;

  always_ff @(posedge clk) begin
    sleep_requested <= group_sleep;
    sleep_armed     <= !rst;
  end

  sleep_follows :
  assert property (@(posedge clk) disable iff (rst) sleep_armed |-> macro_sleep == sleep_requested)
  else $error("data array macro sleep %b, expected %b", macro_sleep, sleep_requested);

  // Read data exactly DATA_READ_LATENCY cycles after the read request
  read_latency :
  assert property (@(posedge gated_clk) disable iff (rst)
      request_valid && !request_write |-> ##DATA_READ_LATENCY read_valid)
  else $error("data array read data late");

  no_spurious_read :
  assert property (@(posedge gated_clk) disable iff (rst) read_valid |-> $past(
      request_valid && !request_write, DATA_READ_LATENCY
  ))
  else $error("data array read data without a request");

  // Flags only with read data
  flags_with_data :
  assert property (@(posedge gated_clk) disable iff (rst)
      !read_valid |-> read_poison == '0 && !read_corrected && !read_uncorrected)
  else $error("data array error flags without read data");

  uncorrected_poisons :
  assert property (@(posedge gated_clk) disable iff (rst) read_uncorrected |-> read_poison != '0)
  else $error("data array uncorrected error without poison");

endmodule

`ifndef SYNTHESIS
bind sp_data_array sp_data_array_checker #(
    .SIZE(SIZE)
) u_sp_data_array_checker (
    .clk             (clk),
    .gated_clk       (gated_clk),
    .rst             (rst),
    .request_valid   (port.request_valid),
    .request_write   (port.request_write),
    .request_set     (port.request_set),
    .request_group   (port.request_way[WAY_BITS-1:$clog2(WAY_GROUP_WAYS)]),
    .read_valid      (port.read_valid),
    .read_poison     (port.read_poison),
    .read_corrected  (port.read_corrected),
    .read_uncorrected(port.read_uncorrected),
    .group_sleep     (port.group_sleep),
    .macro_sleep     (group_asleep),
    .shutdown        (port.shutdown)
);
`endif
