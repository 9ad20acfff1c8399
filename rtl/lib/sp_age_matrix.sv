// Age matrix for oldest-first selection

module sp_age_matrix #(
    parameter int N = 8
) (
    input  logic         clk,
    input  logic         rst,
    input  logic [N-1:0] insert,
    input  logic [N-1:0] request,
    output logic [N-1:0] oldest
);

  // Entry i is older than entry j when older[i][j] is set
  logic [N-1:0][N-1:0] older;

  // Insert as youngest, and among entries inserted together the lower index is older
  always_ff @(posedge clk) begin
    if (rst) begin
      older <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (insert[i]) begin
          older[i] <= insert & ~((N'(1) << (i + 1)) - 1'b1);
        end else begin
          older[i] <= older[i] | insert;
        end
      end
    end
  end

  // Pick the requester that no other requester is older than
  always_comb begin
    for (int j = 0; j < N; j++) begin
      logic blocked;
      blocked = 1'b0;
      for (int i = 0; i < N; i++) begin
        if (i != j && request[i] && older[i][j]) begin
          blocked = 1'b1;
        end
      end
      oldest[j] = request[j] && !blocked;
    end
  end

endmodule
