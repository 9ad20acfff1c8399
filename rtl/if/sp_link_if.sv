// One direction of a ring link between two stops

interface sp_link_if;
  import sp_pkg::*;

  // Flits of the ring direction leaving the sender
  flit_t                  flit;
  logic                   valid;
  msg_class_e             flit_class;
  logic                   last;

  // Slots returned for flits travelling the other way, one per class
  logic [NUM_CLASSES-1:0] credit;

  // Raised one cycle ahead of any flit or credit
  logic                   wake;

  // Sender out of reset
  logic                   ready;

  modport out(output flit, output valid, output flit_class, output last, output credit, output wake, output ready);
  modport in(input flit, input valid, input flit_class, input last, input credit, input wake, input ready);
endinterface
