// Cache bank to the response crossbar

interface sp_bank_rsp_if;
  import sp_pkg::*;

  logic            valid;
  logic            ready;
  core_id_t        core;
  core_txn_t       txn;
  core_fill_kind_e kind;
  state_e          state;
  logic            error;
  poison_t         poison;
  line_data_t      data;

  modport bank(
      output valid,
      output core,
      output txn,
      output kind,
      output state,
      output error,
      output poison,
      output data,
      input ready
  );

  modport crossbar(
      input valid,
      input core,
      input txn,
      input kind,
      input state,
      input error,
      input poison,
      input data,
      output ready
  );
endinterface
