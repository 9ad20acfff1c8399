// Power manager reference model, written from the power specification

localparam int STATE_ON = 0;
localparam int STATE_FLUSHING = 1;
localparam int STATE_OFF = 2;
localparam int STATE_WAKING = 3;

// Registers and sequence as the specification describes them
int                       m_state;
int                       m_step;
logic    [WAY_GROUPS-1:0] m_way;
bit                       m_cache_off;
bit                       m_hold;
logic    [WAY_GROUPS-1:0] m_alloc;
logic    [WAY_GROUPS-1:0] m_sleep;
logic    [WAY_GROUPS-1:0] m_groups;
logic    [WAY_GROUPS-1:0] m_wake;
bit                       m_arm;
bit                       m_first;
bit                       m_quiesce;
bit                       m_enable;
bit                       m_handover;
bit                       m_isolate;
bit                       m_reset_hold;
bit                       m_stopped;
logic    [    BANKS-1:0] m_drained;
bit                       m_event;
bit                       m_accept;
bit                       m_deny;
bit                       m_irq_power;
logic    [           7:0] m_irq_enable;

// APB answers expected after the coming edge
bit                       expect_pready;
bit                       expect_check_data;
logic    [          31:0] expect_prdata;

bit                       model_on;
int unsigned              model_checks;

// Counts for the report and for coverage of the cases
int unsigned              seen_grants_waited;
int unsigned              seen_same_cycle;
int unsigned              seen_denies;
int unsigned              seen_accepts;
int unsigned              seen_sequences;

function automatic void model_reset();
  m_state           = STATE_ON;
  m_step            = SP_NODE_STEP_IDLE;
  m_way             = '1;
  m_cache_off       = 0;
  m_hold            = 0;
  m_alloc           = '1;
  m_sleep           = '0;
  m_groups          = '0;
  m_wake            = '0;
  m_arm             = 0;
  m_first           = 0;
  m_quiesce         = 0;
  m_enable          = 1;
  m_handover        = 0;
  m_isolate         = 0;
  m_reset_hold      = 0;
  m_stopped         = 0;
  m_drained         = '0;
  m_event           = 0;
  m_accept          = 0;
  m_deny            = 0;
  m_irq_power       = 0;
  m_irq_enable      = 0;
  expect_pready     = 0;
  expect_check_data = 0;
  expect_prdata     = 0;
endfunction

function automatic logic [31:0] model_status();
  logic [WAY_GROUPS-1:0] awake = (m_state == STATE_OFF) ? '0 : ~m_sleep;
  return (32'(m_step) << SP_NODE_POWER_STATUS_STEP_SHIFT) |
      (32'(awake) << SP_NODE_POWER_STATUS_GROUP_ACTIVE_SHIFT) |
      (32'(m_step != SP_NODE_STEP_IDLE) << SP_NODE_POWER_STATUS_BUSY_SHIFT) | 32'(m_state);
endfunction

function automatic bit model_read(int unsigned offset, output logic [31:0] value);
  case (offset)
    SP_NODE_WAY_ENABLE_OFFSET: value = 32'(m_way);
    SP_NODE_POWER_CTRL_OFFSET: value = 32'(m_cache_off) | (32'(m_hold) << 1);
    SP_NODE_POWER_STATUS_OFFSET: value = model_status();
    SP_NODE_IRQ_STATUS_OFFSET: value = 32'(m_irq_power) << SP_NODE_IRQ_POWER;
    SP_NODE_IRQ_ENABLE_OFFSET: value = 32'(m_irq_enable);
    default: begin
      value = 0;
      return 0;
    end
  endcase
  return 1;
endfunction

function automatic void model_compare(string what, logic [31:0] seen, logic [31:0] expected);
  model_checks++;
  if (seen !== expected) tb_error($sformatf("%s is %h, expected %h", what, seen, expected));
endfunction

function automatic void start_off();
  m_quiesce = 1;
  m_state   = STATE_FLUSHING;
  m_step    = SP_NODE_STEP_QUIESCE;
  m_first   = 1;
endfunction

function automatic void start_on();
  m_sleep      = '0;
  m_isolate    = 0;
  m_reset_hold = 0;
  m_state      = STATE_WAKING;
  m_step       = SP_NODE_STEP_INITIALIZE;
  m_first      = 1;
endfunction

function automatic void end_sequence();
  m_step  = SP_NODE_STEP_IDLE;
  m_event = 1;
  seen_sequences++;
endfunction

// Check the outputs against the model, then step the model over this edge
always @(posedge clk) begin
  if (model_on && !rst) begin
    model_compare("apb_pready", 32'(pready), 32'(expect_pready));
    if (expect_check_data) model_compare("apb_prdata", prdata, expect_prdata);
    model_compare("power_accept", 32'(power_accept), 32'(m_accept));
    model_compare("power_deny", 32'(power_deny), 32'(m_deny));
    model_compare("flush_req", 32'(flush_req), 32'(m_arm && flush_busy == '0));
    if (flush_req) model_compare("flush_groups", 32'(flush_groups), 32'(m_groups));
    model_compare("group_sleep", 32'(group_sleep), 32'(m_sleep));
    model_compare("cfg.way_group_enable", 32'(cfg.way_group_enable), 32'(m_alloc));
    model_compare("quiesce", 32'(quiesce), 32'(m_quiesce));
    model_compare("core_enable", 32'(core_enable), 32'(m_enable));
    model_compare("cache_off", 32'(cache_off), 32'(m_handover));
    model_compare("cache_isolate", 32'(cache_isolate), 32'(m_isolate));
    model_compare("rst_cache", 32'(rst_cache), 32'(m_reset_hold));
    model_compare("ram_shutdown", 32'(ram_shutdown), 32'(m_reset_hold));
    model_compare("irq", 32'(irq), 32'(m_irq_power && m_irq_enable[SP_NODE_IRQ_POWER]));
  end

  if (rst) begin
    model_reset();
  end else begin
    bit access;
    bit power_write;
    bit busy;
    bit grant;
    bit soc_request;
    bit soc_grant;
    bit deny;
    bit flush_now;
    bit drained;
    bit stopped_before;
    logic [BANKS-1:0] banks_done;
    bit first_before;
    bit arm_before;
    int unsigned offset;
    logic [31:0] value;
    logic [WAY_GROUPS-1:0] new_way;
    logic [WAY_GROUPS-1:0] closing;
    logic [WAY_GROUPS-1:0] opening;

    first_before = m_first;
    arm_before = m_arm;
    access = psel && penable && !pready;
    offset = int'(paddr) & ~3;
    power_write = access && pwrite &&
        (offset == SP_NODE_WAY_ENABLE_OFFSET || offset == SP_NODE_POWER_CTRL_OFFSET);
    busy = (m_step != SP_NODE_STEP_IDLE);
    grant = power_write && !busy;
    soc_request = power_req_valid && !m_accept && !m_deny;
    soc_grant = soc_request && !grant;
    deny = busy || (!power_req_on && m_hold);
    flush_now = m_arm && (flush_busy == '0);
    stopped_before = m_stopped;
    banks_done = m_drained | bank_idle;
    drained = (&banks_done) && engine_idle && agent_idle && handler_idle && quiesced;

    if (power_write && busy) seen_grants_waited++;
    if (soc_request && grant) seen_same_cycle++;

    // APB answer in the next cycle, unless the write waits
    expect_pready = access && !(power_write && !grant);
    expect_check_data = access && !pwrite && model_read(offset, value);
    expect_prdata = expect_check_data ? value : 0;

    // Interrupt bit: the write first, then the event of this cycle
    if (access && pwrite && offset == SP_NODE_IRQ_STATUS_OFFSET && pwdata[SP_NODE_IRQ_POWER])
      m_irq_power = 0;
    if (m_event) m_irq_power = 1;
    if (access && pwrite && offset == SP_NODE_IRQ_ENABLE_OFFSET)
      m_irq_enable = pwdata[7:0] & 8'(SP_NODE_IRQ_MASK);

    // Pulses last one cycle
    m_event  = 0;
    m_first  = 0;
    m_accept = soc_grant && !deny;
    m_deny   = soc_grant && deny;
    if (soc_grant) begin
      if (deny) seen_denies++;
      else seen_accepts++;
    end
    if (flush_now) m_arm = 0;

    // Register writes, granted only between sequences
    if (grant && offset == SP_NODE_POWER_CTRL_OFFSET) begin
      m_hold = pwdata[1];
      m_cache_off = pwdata[0];
      if (pwdata[0] && m_state == STATE_ON) start_off();
      if (!pwdata[0] && m_state == STATE_OFF) start_on();
    end
    new_way = pwdata[WAY_GROUPS-1:0];
    if (grant && offset == SP_NODE_WAY_ENABLE_OFFSET && new_way != '0) begin
      closing = '0;
      opening = '0;
      if (m_state == STATE_ON) begin
        closing = m_way & ~new_way;
        opening = new_way & ~m_way;
      end
      m_way = new_way;
      if (closing != '0) begin
        m_alloc  = m_alloc & ~closing;
        m_arm    = 1;
        m_groups = closing;
        m_wake   = opening;
        m_step   = SP_NODE_STEP_FLUSH;
      end else if (opening != '0) begin
        m_sleep = m_sleep & ~opening;
        m_wake  = opening;
        m_step  = SP_NODE_STEP_GROUP_WAKE;
        m_first = 1;
      end
    end

    // SoC requests
    if (soc_grant && !deny) begin
      if (!power_req_on && m_state == STATE_ON) begin
        m_cache_off = 1;
        start_off();
      end
      if (power_req_on && m_state == STATE_OFF) begin
        m_cache_off = 0;
        start_on();
      end
    end

    // The running sequence, as it stood before this edge
    if (busy) begin
      case (m_step)
        SP_NODE_STEP_QUIESCE: begin
          if (quiesced) m_stopped = 1;
          if (stopped_before) m_drained = banks_done;
          if (quiesced && stopped_before && (&banks_done)) begin
            m_alloc   = '0;
            m_arm     = 1;
            m_groups  = ~m_sleep;
            m_wake    = '0;
            m_stopped = 0;
            m_drained = '0;
            m_step    = SP_NODE_STEP_FLUSH;
          end
        end
        SP_NODE_STEP_FLUSH:
        if (!arm_before && flush_busy == '0) begin
          if (m_state == STATE_FLUSHING) begin
            m_handover = 1;
            m_step = SP_NODE_STEP_DRAIN;
          end else begin
            m_sleep = (m_sleep | m_groups) & ~m_wake;
            if (m_wake != '0) begin
              m_step  = SP_NODE_STEP_GROUP_WAKE;
              m_first = 1;
            end else begin
              end_sequence();
            end
          end
        end
        SP_NODE_STEP_GROUP_WAKE:
        if (!first_before && flush_busy == '0) begin
          m_alloc = m_alloc | m_wake;
          m_wake  = '0;
          end_sequence();
        end
        SP_NODE_STEP_DRAIN: begin
          m_drained = banks_done;
          if (drained) begin
            m_enable  = 0;
            m_drained = '0;
            m_step    = SP_NODE_STEP_STOP;
            m_first   = 1;
          end
        end
        SP_NODE_STEP_STOP:
        if (!first_before) begin
          m_isolate    = 1;
          m_reset_hold = 1;
          m_state      = STATE_OFF;
          end_sequence();
        end
        SP_NODE_STEP_INITIALIZE:
        if (!first_before && (&init_done)) begin
          m_alloc    = m_way;
          m_quiesce  = 0;
          m_enable   = 1;
          m_handover = 0;
          m_state    = STATE_ON;
          if (m_way != '1) begin
            m_arm    = 1;
            m_groups = ~m_way;
            m_wake   = '0;
            m_step   = SP_NODE_STEP_FLUSH;
          end else begin
            end_sequence();
          end
        end
        default: ;
      endcase
    end
  end
end
