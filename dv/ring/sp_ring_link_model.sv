// Die-to-die link delay model

module sp_ring_link_model
  import sp_pkg::*;
  import sp_ring_tb_pkg::*;
(
    input logic          clk,
    input int            delay,
          sp_link_if.in  upstream,
          sp_link_if.out downstream
);

  typedef struct packed {
    flit_t                  flit;
    logic                   valid;
    msg_class_e             flit_class;
    logic                   last;
    logic [NUM_CLASSES-1:0] credit;
    logic                   wake;
    logic                   ready;
  } bundle_t;

  bundle_t stage[MAX_LINK_DELAY];
  bundle_t tail;

  // Shift the whole bundle one stage per cycle
  always_ff @(posedge clk) begin
    stage[0] <= '{
        flit: upstream.flit,
        valid: upstream.valid,
        flit_class: upstream.flit_class,
        last: upstream.last,
        credit: upstream.credit,
        wake: upstream.wake,
        ready: upstream.ready
    };
    for (int i = 1; i < MAX_LINK_DELAY; i++) stage[i] <= stage[i-1];
  end

  // Tap the stage that matches the delay drawn for this link
  assign tail = stage[delay-1];
  assign downstream.flit = tail.flit;
  assign downstream.valid = tail.valid;
  assign downstream.flit_class = tail.flit_class;
  assign downstream.last = tail.last;
  assign downstream.credit = tail.credit;
  assign downstream.wake = tail.wake;
  assign downstream.ready = tail.ready;

endmodule
