// Age matrix bench for one size

module age_bench #(
    parameter int N = 8,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic           rst;
  logic   [N-1:0] insert;
  logic   [N-1:0] request;
  logic   [N-1:0] oldest;
  logic   [N-1:0] inserted;
  longint         stamp    [N];
  longint         now;
  int             picks;

  sp_age_matrix #(
      .N(N)
  ) u_age (
      .clk    (clk),
      .rst    (rst),
      .insert (insert),
      .request(request),
      .oldest (oldest)
  );

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("  N %0d: %s", N, message);
    end
  endtask

  // Smallest stamp among the requesters wins
  function automatic logic [N-1:0] expected_oldest(logic [N-1:0] requests);
    logic [N-1:0] result;
    longint best;
    result = '0;
    best   = 0;
    for (int i = 0; i < N; i++) begin
      if (requests[i] && (result == '0 || stamp[i] < best)) begin
        result = N'(1) << i;
        best   = stamp[i];
      end
    end
    return result;
  endfunction

  always @(negedge clk) begin
    if (!rst) begin
      if (oldest != expected_oldest(request)) begin
        fail($sformatf(
             "requests %b: oldest %b, expected %b", request, oldest, expected_oldest(request)));
      end
      if (request != '0) begin
        picks++;
      end
    end
  end

  // Entries inserted together are ordered by index
  always @(posedge clk) begin
    if (!rst) begin
      for (int i = 0; i < N; i++) begin
        if (insert[i]) begin
          stamp[i] <= now * N + i;
        end
      end
      inserted <= inserted | insert;
      now <= now + 1;
    end
  end

  initial begin
    done     = 1'b0;
    errors   = 0;
    picks    = 0;
    now      = 0;
    inserted = '0;
    rst      = 1'b1;
    insert   = '0;
    request  = '0;
    repeat (2) @(posedge clk);
    rst <= 1'b0;

    // Mostly single inserts, sometimes several together
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic [N-1:0] bits;
      bits = N'({$urandom, $urandom});
      case ($urandom_range(
          3
      ))
        0: insert <= '0;
        1: insert <= bits & N'({$urandom, $urandom});
        default: insert <= N'(1) << $urandom_range(N - 1);
      endcase
      request <= N'({$urandom, $urandom}) & inserted;
      @(posedge clk);
    end

    $display("  N %0d: %0d picks, %0d mismatches", N, picks, errors);
    done = 1'b1;
  end

endmodule
