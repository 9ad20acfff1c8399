-DFORMAL
-DSYNTHESIS
--top sp_output_formal
sp_pkg.sv
sp_link_if.sv
sp_fifo.sv
sp_rr_arb.sv
sp_ring_output.sv
sp_output_formal.sv
