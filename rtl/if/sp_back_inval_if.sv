// Cache bank to the coherence engine, back-invalidation of a victim's cores

interface sp_back_inval_if;
  import sp_pkg::*;

  logic                 request_valid;
  logic                 request_ready;
  line_addr_t           request_addr;
  logic [NUM_CORES-1:0] request_cores;

  // All named cores have given up the line, with its data if one held it dirty
  logic                 done_valid;
  line_addr_t           done_addr;
  logic                 done_dirty;
  line_data_t           done_data;

  modport bank(
      output request_valid,
      output request_addr,
      output request_cores,
      input request_ready,
      input done_valid,
      input done_addr,
      input done_dirty,
      input done_data
  );

  modport engine(
      input request_valid,
      input request_addr,
      input request_cores,
      output request_ready,
      output done_valid,
      output done_addr,
      output done_dirty,
      output done_data
  );
endinterface
