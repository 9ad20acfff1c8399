// Tag pipeline to the data array controller

interface sp_data_array_if;
  import sp_pkg::*;

  localparam int SET_BITS = $clog2(FULL_SETS);

  // Whole-line reads and writes, one per cycle
  logic                request_valid;
  logic                request_write;
  logic [SET_BITS-1:0] request_set;
  logic [WAY_BITS-1:0] request_way;
  line_data_t          request_data;
  poison_t             request_poison;

  // Read data, DATA_READ_LATENCY cycles after the request
  logic                read_valid;
  line_data_t          read_data;
  poison_t             read_poison;
  logic                read_corrected;
  logic                read_uncorrected;

  // Way-group sleep and whole-array shutdown
  logic [WAY_GROUPS-1:0] group_sleep;
  logic                  shutdown;

  modport pipeline(
      output request_valid,
      output request_write,
      output request_set,
      output request_way,
      output request_data,
      output request_poison,
      input read_valid,
      input read_data,
      input read_poison,
      input read_corrected,
      input read_uncorrected,
      output group_sleep,
      output shutdown
  );

  modport array(
      input request_valid,
      input request_write,
      input request_set,
      input request_way,
      input request_data,
      input request_poison,
      output read_valid,
      output read_data,
      output read_poison,
      output read_corrected,
      output read_uncorrected,
      input group_sleep,
      input shutdown
  );
endinterface
