// Cache banks to the writeback buffer

interface sp_wb_if;
  import sp_pkg::*;

  localparam int ENTRIES = FULL_WB_ENTRIES;

  // Dirty victims entering the buffer
  logic       push_valid;
  logic       push_ready;
  line_addr_t push_addr;
  line_data_t push_data;
  poison_t    push_poison;

  // Entry reservations, one taken per bank and cycle while allowed
  logic       reserve_allow;
  logic       reserve_valid;
  logic       release_valid;

  // Entries still held, for the banks' conflict check
  logic       [ENTRIES-1:0] entry_valid;
  line_addr_t [ENTRIES-1:0] entry_addr;

  // Entry freed, wakes requests waiting on its line
  logic       done_valid;
  line_addr_t done_addr;

  // One bank a cycle may take, chosen a cycle ahead from the snoops in compare
  logic       take_request;
  logic       take_allow;

  // Snoop hit on an unsent entry takes the data and cancels the WB
  logic       take_valid;
  line_addr_t take_addr;
  logic       take_hit;
  line_data_t take_data;
  poison_t    take_poison;

  modport bank(
      output push_valid,
      output push_addr,
      output push_data,
      output push_poison,
      input push_ready,
      input reserve_allow,
      output reserve_valid,
      output release_valid,
      input entry_valid,
      input entry_addr,
      input done_valid,
      input done_addr,
      output take_request,
      input take_allow,
      output take_valid,
      output take_addr,
      input take_hit,
      input take_data,
      input take_poison
  );

  modport buffer(
      input push_valid,
      input push_addr,
      input push_data,
      input push_poison,
      output push_ready,
      output reserve_allow,
      input reserve_valid,
      input release_valid,
      output entry_valid,
      output entry_addr,
      output done_valid,
      output done_addr,
      input take_request,
      output take_allow,
      input take_valid,
      input take_addr,
      output take_hit,
      output take_data,
      output take_poison
  );
endinterface
