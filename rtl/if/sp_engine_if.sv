// Cache bank to the coherence engine

interface sp_engine_if;
  import sp_pkg::*;

  localparam int TAG_BITS = 5;

  // Snoop the named cores for one line, as back-invalidation or for a request
  logic                 request_valid;
  logic                 request_ready;
  logic [TAG_BITS-1:0]  request_tag;
  core_snp_op_e         request_op;
  line_addr_t           request_addr;
  logic [NUM_CORES-1:0] request_cores;

  // Every named core has answered, with the line if one held it dirty
  logic                 done_valid;
  logic [TAG_BITS-1:0]  done_tag;
  logic [NUM_CORES-1:0] done_shared;
  logic                 done_dirty;
  line_data_t           done_data;
  poison_t              done_poison;

  modport bank(
      output request_valid,
      output request_tag,
      output request_op,
      output request_addr,
      output request_cores,
      input request_ready,
      input done_valid,
      input done_tag,
      input done_shared,
      input done_dirty,
      input done_data,
      input done_poison
  );

  modport engine(
      input request_valid,
      input request_tag,
      input request_op,
      input request_addr,
      input request_cores,
      output request_ready,
      output done_valid,
      output done_tag,
      output done_shared,
      output done_dirty,
      output done_data,
      output done_poison
  );
endinterface
