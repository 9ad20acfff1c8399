// Register block definitions

package sp_regs_pkg;

  import sp_pkg::*;

  typedef logic [APB_ADDR_BITS-1:0] reg_addr_t;
  typedef logic [APB_DATA_BITS-1:0] reg_data_t;

  // Register offsets
  localparam reg_addr_t REG_ID = 12'h000;
  localparam reg_addr_t REG_CONFIG = 12'h004;
  localparam reg_addr_t REG_STATUS = 12'h008;
  localparam reg_addr_t REG_SCRATCH = 12'h00C;
  localparam reg_addr_t REG_RETRY = 12'h010;
  localparam reg_addr_t REG_GATE = 12'h014;
  localparam reg_addr_t REG_WAY_ENABLE = 12'h020;
  localparam reg_addr_t REG_POWER_CTRL = 12'h024;
  localparam reg_addr_t REG_POWER_STATUS = 12'h028;
  localparam reg_addr_t REG_IRQ_STATUS = 12'h030;
  localparam reg_addr_t REG_IRQ_ENABLE = 12'h034;
  localparam reg_addr_t REG_UE_LOG = 12'h040;
  localparam reg_addr_t REG_UE_ADDR_LO = 12'h044;
  localparam reg_addr_t REG_UE_ADDR_HI = 12'h048;
  localparam reg_addr_t REG_CE_LOG = 12'h050;
  localparam reg_addr_t REG_CE_ADDR_LO = 12'h054;
  localparam reg_addr_t REG_CE_ADDR_HI = 12'h058;
  localparam reg_addr_t REG_ERR_COUNT = 12'h060;

  typedef struct packed {
    logic hold_on;
    logic cache_off;
  } power_ctrl_t;

  typedef enum logic [1:0] {
    CACHE_ON       = 2'd0,
    CACHE_FLUSHING = 2'd1,
    CACHE_OFF      = 2'd2,
    CACHE_WAKING   = 2'd3
  } cache_state_e;

  // Power sequence steps
  typedef enum logic [3:0] {
    STEP_IDLE       = 4'd0,
    STEP_QUIESCE    = 4'd1,
    STEP_FLUSH      = 4'd2,
    STEP_DRAIN      = 4'd3,
    STEP_STOP       = 4'd4,
    STEP_INITIALIZE = 4'd5,
    STEP_GROUP_WAKE = 4'd6
  } power_step_e;


  // Identification
  localparam logic [15:0] ID_PART = 16'h5350;
  localparam logic [7:0] ID_MAJOR = 8'd1;
  localparam logic [7:0] ID_MINOR = 8'd0;

  // Error categories, in IRQ_STATUS bit and ERR_COUNT register order
  typedef enum logic [2:0] {
    CATEGORY_TAG      = 3'd0,
    CATEGORY_DIR      = 3'd1,
    CATEGORY_DATA     = 3'd2,
    CATEGORY_FILTER   = 3'd3,
    CATEGORY_MEM      = 3'd4,
    CATEGORY_PROTOCOL = 3'd5,
    CATEGORY_IO       = 3'd6
  } category_e;

  localparam int CATEGORIES = 7;

  // IRQ_STATUS holds the error categories and, above them, the power event
  localparam int IRQ_BITS = CATEGORIES + 1;

  // Report sources: banks first, then the other units
  localparam int SOURCES = MAX_BANKS + 5;
  localparam int SOURCE_BITS = 4;
  localparam int SOURCE_CORE_PORTS = MAX_BANKS;
  localparam int SOURCE_HOME = MAX_BANKS + 1;
  localparam int SOURCE_MEMORY = MAX_BANKS + 2;
  localparam int SOURCE_IO = MAX_BANKS + 3;
  localparam int SOURCE_SNOOP = MAX_BANKS + 4;

  typedef logic [SOURCE_BITS-1:0] source_t;

  localparam int COUNT_BITS = 16;
  typedef logic [COUNT_BITS-1:0] count_t;

  // Register layouts as read
  typedef struct packed {
    logic [15:0] part;
    logic [7:0]  major;
    logic [7:0]  minor;
  } id_reg_t;

  typedef struct packed {
    logic [21:0] reserved;
    node_id_t    node_id;
    logic [3:0]  banks;
    logic [1:0]  reserved_low;
    logic        layout;
    logic        ring_en;
  } config_reg_t;

  typedef struct packed {
    logic [15:0]  reserved;
    logic [7:0]   backoff;
    logic [3:0]   reserved_low;
    retry_count_t limit;
  } retry_reg_t;

  typedef struct packed {
    logic [3:0]  home_idle;
    logic [11:0] sleep_idle;
    logic [3:0]  ring_idle;
    logic [3:0]  entry_idle;
    logic [7:0]  gate_idle;
  } gate_reg_t;

  typedef struct packed {
    logic [19:0]           reserved;
    power_step_e           step;
    logic [WAY_GROUPS-1:0] group_active;
    logic                  reserved_low;
    logic                  busy;
    cache_state_e          cache_state;
  } power_status_reg_t;

  // Power register values from the power manager, and its end-of-sequence pulse
  typedef struct packed {
    logic [WAY_GROUPS-1:0] way_enable;
    power_ctrl_t           ctrl;
    power_status_reg_t     status;
    logic [WAY_GROUPS-1:0] allocate_groups;
    logic                  done;
  } power_regs_t;

  typedef struct packed {
    logic [19:0] reserved;
    source_t     source;
    err_kind_e   kind;
    logic [1:0]  reserved_low;
    logic        overflow;
    logic        valid;
  } log_reg_t;

  // PA[31:6] and PA[45:32] of a logged line
  typedef struct packed {
    logic [25:0] addr;
    logic [5:0]  reserved;
  } addr_low_reg_t;

  typedef struct packed {
    logic [APB_DATA_BITS-LINE_ADDR_BITS+26-1:0] reserved;
    logic [LINE_ADDR_BITS-26-1:0]               addr;
  } addr_high_reg_t;

  typedef struct packed {
    count_t ue;
    count_t ce;
  } count_reg_t;

  // One error log: the first report of its class
  typedef struct packed {
    logic       valid;
    logic       overflow;
    err_kind_e  kind;
    source_t    source;
    line_addr_t addr;
  } err_log_t;

  function automatic logic kind_corrected(err_kind_e kind);
    return (kind == ERR_TAG_CE) || (kind == ERR_DIR_CE) || (kind == ERR_DATA_CE) ||
        (kind == ERR_FILTER_CE);
  endfunction

  function automatic category_e kind_category(err_kind_e kind, logic from_io);
    if (from_io) return CATEGORY_IO;
    case (kind)
      ERR_TAG_CE, ERR_TAG_UE: return CATEGORY_TAG;
      ERR_DIR_CE, ERR_DIR_UE: return CATEGORY_DIR;
      ERR_DATA_CE, ERR_DATA_UE: return CATEGORY_DATA;
      ERR_FILTER_CE, ERR_FILTER_UE: return CATEGORY_FILTER;
      ERR_MEM_READ, ERR_MEM_WRITE: return CATEGORY_MEM;
      default: return CATEGORY_PROTOCOL;
    endcase
  endfunction

endpackage
