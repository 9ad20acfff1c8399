[tasks]
priority
bound

[options]
mode prove

[engines]
abc pdr

[script]
priority: read_slang -DCHECK_PRIORITY -f output.f
bound: read_slang -DCHECK_BOUND -f output.f
prep -top sp_output_formal

[files]
dv/formal/output.f
rtl/pkg/sp_pkg.sv
rtl/if/sp_link_if.sv
rtl/lib/sp_fifo.sv
rtl/lib/sp_rr_arb.sv
rtl/ring/sp_ring_output.sv
dv/formal/sp_output_formal.sv
