// Data array with flat ports for equivalence checks

module sp_data_array_flat
  import sp_pkg::*;
#(
    parameter size_e SIZE = SIZE_LAYOUT
) (
    input  logic                               clk,
    input  logic                               rst,
    input  logic                               request_valid,
    input  logic                               request_write,
    input  logic       [$clog2(FULL_SETS)-1:0] request_set,
    input  logic       [         WAY_BITS-1:0] request_way,
    input  line_data_t                         request_data,
    input  poison_t                            request_poison,
    input  logic       [       WAY_GROUPS-1:0] group_sleep,
    input  logic                               shutdown,
    output logic                               read_valid,
    output line_data_t                         read_data,
    output poison_t                            read_poison,
    output logic                               read_corrected,
    output logic                               read_uncorrected
);

  sp_data_array_if port ();

  assign port.request_valid  = request_valid;
  assign port.request_write  = request_write;
  assign port.request_set    = request_set;
  assign port.request_way    = request_way;
  assign port.request_data   = request_data;
  assign port.request_poison = request_poison;
  assign port.group_sleep    = group_sleep;
  assign port.shutdown       = shutdown;

  assign read_valid          = port.read_valid;
  assign read_data           = port.read_data;
  assign read_poison         = port.read_poison;
  assign read_corrected      = port.read_corrected;
  assign read_uncorrected    = port.read_uncorrected;

  // One clock drives both clock inputs, because the proofs cover the datapath and not the gate
  sp_data_array #(
      .SIZE(SIZE)
  ) u_data_array (
      .clk      (clk),
      .gated_clk(clk),
      .rst      (rst),
      .port     (port)
  );

endmodule
