// Fault injection controls of the error tests

package sp_top_fault_pkg;
  import sp_pkg::*;

  localparam int PROBE_BITS = 4096;

  typedef logic [PROBE_BITS-1:0] probe_word_t;

  typedef enum int {
    PROBE_READ,
    PROBE_FLIP
  } probe_op_e;

  typedef struct {
    string name;
    int    depth;
    int    width;
  } probe_ram_t;

  // Every RAM model of the build, in the order the probes started
  probe_ram_t probe_rams[$];

  // One request at a time, taken by the probe of that RAM when the serial number changes
  int probe_serial;
  bit probe_pending;
  int probe_target;
  probe_op_e probe_op;
  int probe_row;
  probe_word_t probe_mask;
  probe_word_t probe_result;

  function automatic int probe_register(string name, int depth, int width);
    probe_rams.push_back('{name: name, depth: depth, width: width});
    return probe_rams.size() - 1;
  endfunction

  // One message put on an idle cycle of a link, named by the link model's instance path. The
  // receiver returns a credit for it, so one credit of its class is taken off the opposite link.
  bit link_inject_pending;
  string link_inject_name;
  flit_t link_inject_flit;
  msg_class_e link_inject_class;
  bit link_swallow_pending;
  string link_swallow_name;
  msg_class_e link_swallow_class;

endpackage
