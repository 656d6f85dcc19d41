// SECDED round trip at several widths with every single and double bit error.
module tb_secded_width #(
    parameter int unsigned W = 16
) (
    output int errors_o,
    output bit done_o
);
  localparam int unsigned R = cel_secded_pkg::hamming_bits(W);
  localparam int unsigned C = R + 1;
  localparam int unsigned N = W + C;

  logic [W-1:0] data;
  logic [C-1:0] check;
  logic [W-1:0] rx_data;
  logic [C-1:0] rx_check;
  logic [W-1:0] corrected;
  logic single;
  logic double;

  cel_secded_enc #(
      .DATA_W(W)
  ) u_enc (
      .data_i (data),
      .check_o(check)
  );

  cel_secded_dec #(
      .DATA_W(W)
  ) u_dec (
      .data_i  (rx_data),
      .check_i (rx_check),
      .data_o  (corrected),
      .single_o(single),
      .double_o(double)
  );

  // REFERENCE CODE
  // Extended Hamming code written out from its definition: data bits fill
  // the codeword positions from 3 upwards that are not powers of two, check
  // bit j is the parity of the positions with bit j set, and the top bit is
  // the parity of everything else.
  function automatic logic [C-1:0] reference_check(input logic [W-1:0] value);
    logic [C-1:0] result;
    int unsigned position;
    int unsigned placed;
    result   = '0;
    position = 1;
    placed   = 0;
    while (placed < W) begin
      if ((position & (position - 1)) != 0) begin
        for (int unsigned j = 0; j < R; j++) begin
          if ((position >> j) & 1) result[j] ^= value[placed];
        end
        placed++;
      end
      position++;
    end
    result[R] = (^value) ^ (^result[R-1:0]);
    return result;
  endfunction

  function automatic logic [W-1:0] random_data();
    logic [W+31:0] value;
    for (int unsigned b = 0; b < W; b += 32) value[b+:32] = $urandom;
    return value[W-1:0];
  endfunction

  int errors = 0;
  int unsigned pairs = 0;

  task automatic apply(input logic [W-1:0] value, input logic [N-1:0] flip);
    logic [N-1:0] word;
    data = value;
    #1;
    word = {check, value} ^ flip;
    rx_data = word[W-1:0];
    rx_check = word[N-1:W];
    #1;
  endtask

  task automatic fail(input string what, input int unsigned i, input int unsigned j);
    if (errors < 10) $error("width %0d: %s, bits %0d and %0d", W, what, i, j);
    errors++;
  endtask

  initial begin
    logic [W-1:0] value;
    done_o = 1'b0;

    // encoder against the reference, and clean words
    for (int trial = 0; trial < 300; trial++) begin
      value = (trial == 0) ? '0 : (trial == 1) ? '1 : random_data();
      apply(value, '0);
      if (check !== reference_check(value)) fail("check bits differ from the reference", 0, 0);
      if (single || double || corrected !== value) fail("clean word flagged", 0, 0);
    end

    // every single bit error is corrected
    for (int unsigned i = 0; i < N; i++) begin
      value = random_data();
      apply(value, N'(1) << i);
      if (!single || double) fail("single error not flagged as single", i, i);
      if (corrected !== value) fail("single error not corrected", i, i);
    end

    // every double bit error is detected
    for (int unsigned i = 0; i < N; i++) begin
      value = random_data();
      for (int unsigned j = i + 1; j < N; j++) begin
        apply(value, (N'(1) << i) | (N'(1) << j));
        pairs++;
        if (single || !double) fail("double error not flagged as double", i, j);
      end
    end

    if (pairs != N * (N - 1) / 2) fail("pair count", pairs, N);
    $display("width %0d: %0d check bits, %0d single and %0d double errors, %0d failures", W, C, N,
             pairs, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end
endmodule

module tb;
  localparam int unsigned WIDTHS = 4;
  int errors[WIDTHS];
  bit done  [WIDTHS];

  tb_secded_width #(
      .W(16)
  ) u_w16 (
      .errors_o(errors[0]),
      .done_o  (done[0])
  );
  tb_secded_width #(
      .W(64)
  ) u_w64 (
      .errors_o(errors[1]),
      .done_o  (done[1])
  );
  tb_secded_width #(
      .W(160)
  ) u_w160 (
      .errors_o(errors[2]),
      .done_o  (done[2])
  );
  tb_secded_width #(
      .W(512)
  ) u_w512 (
      .errors_o(errors[3]),
      .done_o  (done[3])
  );

  initial begin
    int total;
    wait (done[0] && done[1] && done[2] && done[3]);
    total = errors[0] + errors[1] + errors[2] + errors[3];
    if (total == 0) $display("PASS prim_secded");
    else $fatal(1, "FAIL prim_secded: %0d failures", total);
    $finish;
  end
endmodule
