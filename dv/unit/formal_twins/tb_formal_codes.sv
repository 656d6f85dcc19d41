// Random stimulus for the SECDED and distance-three proof harnesses, which carry the concurrent twins of their checks.
module tb_formal_secded_width #(
    parameter int unsigned DATA_W = 64
) (
    input  logic clk_i,
    input  logic rst_ni,
    output int   clean_o,
    output int   single_o,
    output int   double_o,
    output int   check_bit_o
);
  localparam int unsigned CHECK_W = cel_secded_pkg::hamming_bits(DATA_W) + 1;
  localparam int unsigned CODE_W = DATA_W + CHECK_W;
  localparam int unsigned POS_W = $clog2(CODE_W);

  logic [DATA_W-1:0] data;
  logic              flip_a;
  logic [ POS_W-1:0] pos_a;
  logic              flip_b;
  logic [ POS_W-1:0] pos_b;
  logic [DATA_W-1:0] data_out;
  logic              single;
  logic              double;

  cel_secded_formal #(
      .DATA_W(DATA_W)
  ) u_harness (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .data_i  (data),
      .flip_a_i(flip_a),
      .pos_a_i (pos_a),
      .flip_b_i(flip_b),
      .pos_b_i (pos_b),
      .data_o  (data_out),
      .single_o(single),
      .double_o(double)
  );

  function automatic int unsigned below(input int unsigned limit);
    int unsigned draw;
    draw = $urandom;
    return draw % limit;
  endfunction

  // STIMULUS
  // Data is drawn 32 bits at a time, and the two positions are mostly
  // distinct so that every weight is frequent.
  logic [DATA_W+31:0] draws;

  always @(negedge clk_i) begin
    for (int unsigned i = 0; i < DATA_W; i += 32) draws[i+:32] = $urandom;
    data   = draws[DATA_W-1:0];
    flip_a = below(4) != 0;
    flip_b = below(2) != 0;
    pos_a  = POS_W'(below(CODE_W));
    pos_b  = (below(8) == 0) ? pos_a : POS_W'(below(CODE_W));
  end

  // REACHED CASES
  initial begin
    clean_o = 0;
    single_o = 0;
    double_o = 0;
    check_bit_o = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      case (u_harness.weight)
        2'd0: clean_o <= clean_o + 1;
        2'd1: single_o <= single_o + 1;
        default: double_o <= double_o + 1;
      endcase
      if ((u_harness.weight == 2'd1) && (u_harness.error[CODE_W-1:DATA_W] != '0)) begin
        check_bit_o <= check_bit_o + 1;
      end
    end
  end
endmodule

module tb;
  import cel_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WIDTHS = 8;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // SECDED AT EVERY WIDTH THE DESIGN USES
  int clean[WIDTHS];
  int single[WIDTHS];
  int double[WIDTHS];
  int check_bit[WIDTHS];

  localparam int unsigned WIDTH_LIST[WIDTHS] = '{10, 20, 40, 57, 64, 65, 160, 269};

  for (genvar w = 0; w < WIDTHS; w++) begin : g_width
    tb_formal_secded_width #(
        .DATA_W(WIDTH_LIST[w])
    ) u_width (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .clean_o    (clean[w]),
        .single_o   (single[w]),
        .double_o   (double[w]),
        .check_bit_o(check_bit[w])
    );
  end

  // DISTANCE-THREE CODES
  localparam int unsigned CODES = 31;

  logic [4:0] sel;
  logic [2:0] pos;
  logic       clean_illegal;
  logic       flipped_illegal;
  bit         pair_seen       [CODES][D3_W];

  cel_d3_formal u_d3 (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .sel_i            (sel),
      .pos_i            (pos),
      .clean_illegal_o  (clean_illegal),
      .flipped_illegal_o(flipped_illegal)
  );

  always @(negedge clk) begin
    int unsigned draw;
    draw = $urandom;
    sel  = 5'(draw % CODES);
    draw = $urandom;
    pos  = 3'(draw % D3_W);
  end

  always @(posedge clk) begin
    if (rst_n) pair_seen[sel][pos] <= 1'b1;
  end

  initial begin
    int unsigned seed;
    int unsigned pairs;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(negedge clk);

    for (int w = 0; w < WIDTHS; w++) begin
      $display("width %0d: %0d clean, %0d single, %0d double, %0d single in a check bit",
               WIDTH_LIST[w], clean[w], single[w], double[w], check_bit[w]);
      if (clean[w] < 100 || single[w] < 100 || double[w] < 100 || check_bit[w] == 0) begin
        $error("width %0d: a weight or a check-bit error was not reached", WIDTH_LIST[w]);
      end
    end
    pairs = 0;
    for (int c = 0; c < CODES; c++) begin
      for (int p = 0; p < D3_W; p++) pairs += pair_seen[c][p];
    end
    $display("distance-three code and bit pairs: %0d of %0d", pairs, CODES * D3_W);
    if (u_d3.CODES != CODES)
      $error("the harness lists %0d codes, the testbench %0d", u_d3.CODES, CODES);
    if (pairs != CODES * D3_W) $error("not every code was flipped at every bit");
    $display("PASS formal_twin_codes");
    $finish;
  end
endmodule
