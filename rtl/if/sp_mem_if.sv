// Home agent to memory port

interface sp_mem_if;
  import sp_pkg::*;

  // Line reads, one ID per home tracker
  logic                   read_valid;
  logic                   read_ready;
  line_addr_t             read_addr;
  logic [MEM_ID_BITS-1:0] read_id;

  logic                   read_data_valid;
  logic [MEM_ID_BITS-1:0] read_data_id;
  line_data_t             read_data;
  poison_t                read_data_poison;
  logic                   read_data_error;

  // Line writes, whole or masked
  logic                   write_valid;
  logic                   write_ready;
  line_addr_t             write_addr;
  line_data_t             write_data;
  byte_mask_t             write_mask;
  poison_t                write_poison;

  modport home(
      output read_valid,
      output read_addr,
      output read_id,
      input read_ready,
      input read_data_valid,
      input read_data_id,
      input read_data,
      input read_data_poison,
      input read_data_error,
      output write_valid,
      output write_addr,
      output write_data,
      output write_mask,
      output write_poison,
      input write_ready
  );

  modport port(
      input read_valid,
      input read_addr,
      input read_id,
      output read_ready,
      output read_data_valid,
      output read_data_id,
      output read_data,
      output read_data_poison,
      output read_data_error,
      input write_valid,
      input write_addr,
      input write_data,
      input write_mask,
      input write_poison,
      output write_ready
  );
endinterface
