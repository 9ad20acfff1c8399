// I/O coherence port definitions

package sp_io_pkg;
  import sp_pkg::*;

  localparam int IO_BEATS_BITS = 9;
  localparam int IO_TRACKER_BITS = $clog2(IO_TRACKERS);
  localparam int IO_LANE_BITS = $clog2(BEAT_BYTES);

  typedef logic [IO_ID_BITS-1:0] io_id_t;
  typedef logic [IO_BEATS_BITS-1:0] io_beats_t;
  typedef logic [IO_TRACKER_BITS-1:0] io_tracker_t;
  typedef logic [IO_TRACKERS-1:0] io_tracker_mask_t;
  typedef logic [BEAT_BYTES-1:0] io_lanes_t;

  // AXI response codes
  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } io_resp_e;

  // AXI burst types
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam logic [1:0] BURST_RESERVED = 2'b11;

  // Largest beat that the 256-bit data bus carries
  localparam logic [2:0] MAX_SIZE = 3'd5;

  // One burst from an address channel
  typedef struct packed {
    io_id_t             id;
    logic [PA_BITS-1:0] addr;
    logic [7:0]         len;
    logic [2:0]         size;
    logic [1:0]         burst;
    logic               lock;
  } io_burst_t;

  // One beat of a burst, as the address walk places it
  typedef struct packed {
    io_id_t     id;
    line_addr_t line;
    logic       half;
    io_lanes_t  lanes;
    logic       first;
    logic       open;
    logic       close;
    logic       last;
    io_resp_e   fail;
    logic       exclusive;
  } io_beat_t;

  // Progress of a line operation
  typedef enum logic [2:0] {
    PHASE_WAIT    = 3'd0,
    PHASE_SEND    = 3'd1,
    PHASE_SENT    = 3'd2,
    PHASE_BACKOFF = 3'd3,
    PHASE_DONE    = 3'd4
  } io_phase_e;

  typedef struct packed {
    logic         valid;
    logic         write;
    logic         closed;
    logic         local_only;
    io_phase_e    phase;
    io_id_t       id;
    line_addr_t   addr;
    logic         last;
    io_resp_e     resp;
    io_beats_t    beats;
    io_beats_t    low_beats;
    io_beats_t    returned;
    retry_count_t retry_count;
    logic         reserved;
    logic [7:0]   backoff;
    poison_t      poison;
    logic         error;
  } io_op_t;

endpackage
