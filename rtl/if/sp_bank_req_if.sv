// Core ports to one cache bank

interface sp_bank_req_if;
  import sp_pkg::*;

  // Requests, one input queue per core at the bank
  logic       [NUM_CORES-1:0] valid;
  logic       [NUM_CORES-1:0] ready;
  core_op_e   [NUM_CORES-1:0] op;
  core_txn_t  [NUM_CORES-1:0] txn;
  line_addr_t [NUM_CORES-1:0] addr;
  line_data_t [NUM_CORES-1:0] data;
  poison_t    [NUM_CORES-1:0] poison;

  // Early wake from the classification stage
  logic       [NUM_CORES-1:0] wake;

  // Fill acknowledgments for fills this bank sent
  logic       [NUM_CORES-1:0] fill_ack_valid;
  core_txn_t  [NUM_CORES-1:0] fill_ack_txn;

  modport port(
      output valid,
      output op,
      output txn,
      output addr,
      output data,
      output poison,
      output wake,
      output fill_ack_valid,
      output fill_ack_txn,
      input ready
  );

  modport bank(
      input valid,
      input op,
      input txn,
      input addr,
      input data,
      input poison,
      input wake,
      input fill_ack_valid,
      input fill_ack_txn,
      output ready
  );
endinterface
