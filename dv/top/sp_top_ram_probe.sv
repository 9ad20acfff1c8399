// RAM model probe

module sp_top_ram_probe
  import sp_top_fault_pkg::*;
#(
    parameter int DEPTH = 1,
    parameter int WIDTH = 1
);

  int id;

  // Register by instance name, so tests find a RAM by its place in the hierarchy
  initial begin
    if (WIDTH > PROBE_BITS) $fatal(1, "%m: RAM of %0d bits is wider than the probe", WIDTH);
    id = probe_register($sformatf("%m"), DEPTH, WIDTH);
  end

  // Serve each request as it is posted, because the RAM's own clock may be gated
  always @(probe_serial) begin
    if (probe_pending && probe_target == id) begin
      if (probe_row < 0 || probe_row >= DEPTH) $fatal(1, "%m: row %0d out of range", probe_row);
      case (probe_op)
        PROBE_FLIP: gen_array.mem[probe_row] = gen_array.mem[probe_row] ^ WIDTH'(probe_mask);
        default: probe_result = PROBE_BITS'(gen_array.mem[probe_row]);
      endcase
      probe_pending = 0;
    end
  end

endmodule
