// Coherence engine to the core ports

interface sp_core_snoop_if;
  import sp_pkg::*;

  // Snoops, one channel per core
  logic         [NUM_CORES-1:0] snoop_valid;
  logic         [NUM_CORES-1:0] snoop_ready;
  core_snp_op_e [NUM_CORES-1:0] snoop_op;
  line_addr_t   [NUM_CORES-1:0] snoop_addr;
  core_snp_id_t [NUM_CORES-1:0] snoop_id;

  // Snoop responses, with the line when the core held it dirty
  logic         [NUM_CORES-1:0] response_valid;
  logic         [NUM_CORES-1:0] response_ready;
  core_snp_id_t [NUM_CORES-1:0] response_id;
  state_e       [NUM_CORES-1:0] response_state;
  logic         [NUM_CORES-1:0] response_has_data;
  line_data_t   [NUM_CORES-1:0] response_data;
  poison_t      [NUM_CORES-1:0] response_poison;

  modport engine(
      output snoop_valid,
      output snoop_op,
      output snoop_addr,
      output snoop_id,
      input snoop_ready,
      input response_valid,
      input response_id,
      input response_state,
      input response_has_data,
      input response_data,
      input response_poison,
      output response_ready
  );

  modport port(
      input snoop_valid,
      input snoop_op,
      input snoop_addr,
      input snoop_id,
      output snoop_ready,
      output response_valid,
      output response_id,
      output response_state,
      output response_has_data,
      output response_data,
      output response_poison,
      input response_ready
  );
endinterface
