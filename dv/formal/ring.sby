[tasks]
credit
gate
order
reach

[options]
credit: mode prove
gate: mode prove
order: mode prove
order: depth 3
reach: mode bmc
reach: depth 40
reach: expect fail

[engines]
credit: abc pdr
gate: abc pdr
order: smtbmc yices
reach: abc bmc3

[script]
credit: read_slang -DCHECK_CREDIT -G LINK_DELAY=1 -f ring.f
gate: read_slang -DCHECK_GATE -G LINK_DELAY=1 -f ring.f
order: read_slang -DCHECK_ORDER -G LINK_DELAY=1 -f ring.f
reach: read_slang -DCHECK_REACH -G LINK_DELAY=1 -f ring.f
# Flatten and split to single bits, so that the message payloads and header
# fields that no property reads are removed before the proof
prep -flatten -top sp_ring_formal
memory_map
opt -full
simplemap
opt_clean

[files]
dv/formal/ring.f
rtl/pkg/sp_pkg.sv
rtl/if/sp_link_if.sv
rtl/if/sp_msg_if.sv
dv/formal/sp_clock_gate_open.sv
rtl/lib/sp_idle_gate.sv
rtl/lib/sp_fifo.sv
rtl/lib/sp_rr_arb.sv
rtl/ring/sp_ring_buffer.sv
rtl/ring/sp_ring_input.sv
rtl/ring/sp_ring_output.sv
rtl/ring/sp_ring_eject.sv
rtl/ring/sp_ring_stop.sv
dv/formal/sp_ring_formal.sv
