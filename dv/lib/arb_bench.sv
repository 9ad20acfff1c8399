// Round-robin arbiter bench for one width

module arb_bench #(
    parameter int N = 4,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic         rst;
  logic [N-1:0] request;
  logic         accept;
  logic [N-1:0] grant;
  int           last;
  int           grants;

  sp_rr_arb #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst    (rst),
      .request(request),
      .accept (accept),
      .grant  (grant)
  );

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("  N %0d: %s", N, message);
    end
  endtask

  // Search from the requester after the last accepted one
  function automatic logic [N-1:0] expected_grant(logic [N-1:0] requests, int after);
    for (int k = 1; k <= N; k++) begin
      int index;
      index = (after + k) % N;
      if (requests[index]) begin
        return N'(1) << index;
      end
    end
    return '0;
  endfunction

  always @(negedge clk) begin
    if (!rst) begin
      if (grant != expected_grant(request, last)) begin
        fail($sformatf(
             "requests %b: grant %b, expected %b", request, grant, expected_grant(request, last)));
      end
    end
  end

  always @(posedge clk) begin
    if (!rst && accept && grant != '0) begin
      for (int i = 0; i < N; i++) begin
        if (grant[i]) begin
          last <= i;
        end
      end
      grants <= grants + 1;
    end
  end

  initial begin
    done    = 1'b0;
    errors  = 0;
    grants  = 0;
    last    = N - 1;
    rst     = 1'b1;
    request = '0;
    accept  = 1'b0;
    repeat (2) @(posedge clk);
    rst <= 1'b0;

    // Random requests, some cycles with every requester active
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      request <= (cycle % 8 < 2) ? '1 : N'({$urandom, $urandom});
      accept  <= ($urandom_range(3) != 0);
      @(posedge clk);
    end

    $display("  N %0d: %0d grants accepted, %0d mismatches", N, grants, errors);
    done = 1'b1;
  end

endmodule
