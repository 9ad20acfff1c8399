// Cache bank reset walker

module sp_bank_walker
  import sp_pkg::*;
  import sp_bank_pkg::*;
#(
    parameter size_e SIZE = SIZE_FULL
) (
    input  logic clk,
    input  logic rst,
    output logic walk_valid,
    output set_t walk_set,
    output logic init_done
);

  localparam set_t LAST_SET = set_t'(cfg_sets(SIZE) - 1);

  // The walk starts in the first cycle after reset, so the RAMs can stay shut down while the
  // cache domain is held in reset
  always_ff @(posedge clk) begin
    if (rst) begin
      walk_valid <= 1'b0;
      walk_set   <= '0;
      init_done  <= 1'b0;
    end else if (walk_valid) begin
      walk_set <= walk_set + 1'b1;
      if (walk_set == LAST_SET) begin
        walk_valid <= 1'b0;
        init_done  <= 1'b1;
      end
    end else if (!init_done) begin
      walk_valid <= 1'b1;
    end
  end

endmodule
