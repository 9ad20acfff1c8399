// Message channel between node agents

interface sp_msg_if;
  import sp_pkg::*;

  logic       valid;
  logic       ready;
  msg_hdr_t   hdr;
  line_data_t data;

  modport source(output valid, output hdr, output data, input ready);
  modport sink(input valid, input hdr, input data, output ready);
  modport monitor(input valid, input ready, input hdr, input data);
endinterface
