// RAM wrappers in flop and macro configurations against a reference array.
module tb_ram1p_inst #(
    parameter int unsigned WIDTH  = 16,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned CYCLES = 6000
) (
    input  logic clk_i,
    output int   errors_o,
    output bit   done_o
);
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit MACRO = (WIDTH * DEPTH) > 4096;

  logic req = 1'b0;
  logic we = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] rdata;

  cel_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expect_known = 0;
  int errors = 0;
  int unsigned reads = 0;
  int unsigned compared = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] value;
    for (int unsigned b = 0; b < WIDTH; b += 32) value[b+:32] = $urandom;
    return value[WIDTH-1:0];
  endfunction

  // a small window makes reads of written words frequent, the rest reaches every bank
  function automatic logic [ADDR_W-1:0] random_addr();
    if ($urandom_range(3) == 0) return ADDR_W'($urandom_range(DEPTH - 1));
    return ADDR_W'(($urandom_range(15) * 97 + DEPTH / 2) % DEPTH);
  endfunction

  initial begin
    done_o = 1'b0;
    @(posedge clk_i);
    for (int unsigned cycle = 0; cycle < DEPTH + CYCLES; cycle++) begin
      @(negedge clk_i);
      if (expect_known) compared++;
      if (expect_known && rdata !== expected) begin
        if (errors < 10)
          $error(
              "1p %0dx%0d (macro %0b) at %0t: read %h, expected %h",
              DEPTH,
              WIDTH,
              MACRO,
              $time,
              rdata,
              expected
          );
        errors++;
      end
      req <= ($urandom_range(3) != 0);
      we <= (cycle < DEPTH) ? 1'b1 : ($urandom_range(1) == 0);
      addr <= (cycle < DEPTH) ? ADDR_W'(cycle) : random_addr();
      wdata <= random_word();
      @(posedge clk_i);
      #1;
      if (req && !we) begin
        expect_known = written[addr];
        expected = model[addr];
        reads++;
      end
      if (req && we) begin
        model[addr]   = wdata;
        written[addr] = 1;
      end
    end
    if (compared < CYCLES / 4) begin
      $error("1p %0dx%0d: only %0d cycles compared", DEPTH, WIDTH, compared);
      errors++;
    end
    $display("1p %0dx%0d (macro %0b): %0d reads, %0d cycles compared, %0d failures", DEPTH, WIDTH,
             MACRO, reads, compared, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end
endmodule

module tb_ram2p_inst #(
    parameter int unsigned WIDTH  = 10,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned CYCLES = 6000
) (
    input  logic clk_i,
    output int   errors_o,
    output bit   done_o
);
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit MACRO = (WIDTH * DEPTH) > 4096;

  logic we = 1'b0;
  logic [ADDR_W-1:0] waddr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic re = 1'b0;
  logic [ADDR_W-1:0] raddr = '0;
  logic [WIDTH-1:0] rdata;
  logic next_we;
  logic [ADDR_W-1:0] next_waddr;
  logic next_re;
  logic [ADDR_W-1:0] next_raddr;
  int unsigned collisions = 0;  // reads dropped because they met the write

  cel_ram_2p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expect_known = 0;
  int errors = 0;
  int unsigned reads = 0;
  int unsigned compared = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] value;
    for (int unsigned b = 0; b < WIDTH; b += 32) value[b+:32] = $urandom;
    return value[WIDTH-1:0];
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    if ($urandom_range(3) == 0) return ADDR_W'($urandom_range(DEPTH - 1));
    return ADDR_W'(($urandom_range(15) * 97 + DEPTH / 2) % DEPTH);
  endfunction

  initial begin
    done_o = 1'b0;
    @(posedge clk_i);
    for (int unsigned cycle = 0; cycle < DEPTH + CYCLES; cycle++) begin
      @(negedge clk_i);
      if (expect_known) compared++;
      if (expect_known && rdata !== expected) begin
        if (errors < 10)
          $error(
              "2p %0dx%0d (macro %0b) at %0t: read %h, expected %h",
              DEPTH,
              WIDTH,
              MACRO,
              $time,
              rdata,
              expected
          );
        errors++;
      end
      next_we = (cycle < DEPTH) || ($urandom_range(1) == 0);
      next_waddr = (cycle < DEPTH) ? ADDR_W'(cycle) : random_addr();
      next_re = (cycle >= DEPTH / 2) && ($urandom_range(2) != 0);
      next_raddr = random_addr();
      // the wrapper forbids a read of the word written in the same cycle
      if (next_we && next_re && (next_raddr == next_waddr)) begin
        next_re = 1'b0;
        collisions++;
      end
      we <= next_we;
      waddr <= next_waddr;
      wdata <= random_word();
      re <= next_re;
      raddr <= next_raddr;
      @(posedge clk_i);
      #1;
      if (re) begin
        expect_known = written[raddr];
        expected = model[raddr];
        reads++;
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1;
      end
    end
    if (compared < CYCLES / 4) begin
      $error("2p %0dx%0d: only %0d cycles compared", DEPTH, WIDTH, compared);
      errors++;
    end
    $display(
        "2p %0dx%0d (macro %0b): %0d reads, %0d dropped at the write address, %0d cycles compared, %0d failures",
        DEPTH, WIDTH, MACRO, reads, collisions, compared, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end
endmodule

module tb;
  localparam int unsigned CONFIGS = 13;
  logic clk = 1'b0;
  always #5 clk = ~clk;

  int errors[CONFIGS];
  bit done  [CONFIGS];

  // single port: flops, one macro, a short macro, two wide tiles, banks of wide tiles
  tb_ram1p_inst #(
      .WIDTH(16),
      .DEPTH(64)
  ) u_1p_flops (
      .clk_i   (clk),
      .errors_o(errors[0]),
      .done_o  (done[0])
  );
  tb_ram1p_inst #(
      .WIDTH(7),
      .DEPTH(512)
  ) u_1p_flops_edge (
      .clk_i   (clk),
      .errors_o(errors[1]),
      .done_o  (done[1])
  );
  tb_ram1p_inst #(
      .WIDTH(64),
      .DEPTH(256)
  ) u_1p_macro (
      .clk_i   (clk),
      .errors_o(errors[2]),
      .done_o  (done[2])
  );
  tb_ram1p_inst #(
      .WIDTH(64),
      .DEPTH(200)
  ) u_1p_short (
      .clk_i   (clk),
      .errors_o(errors[3]),
      .done_o  (done[3])
  );
  tb_ram1p_inst #(
      .WIDTH(160),
      .DEPTH(256)
  ) u_1p_wide (
      .clk_i   (clk),
      .errors_o(errors[4]),
      .done_o  (done[4])
  );
  tb_ram1p_inst #(
      .WIDTH(100),
      .DEPTH(600)
  ) u_1p_deep (
      .clk_i   (clk),
      .errors_o(errors[5]),
      .done_o  (done[5])
  );
  tb_ram1p_inst #(
      .WIDTH(70),
      .DEPTH(4500)
  ) u_1p_banks (
      .clk_i   (clk),
      .errors_o(errors[6]),
      .done_o  (done[6])
  );

  // two port: flops, 16 and 32 bit tiles, narrow words, wide words, banks
  tb_ram2p_inst #(
      .WIDTH(10),
      .DEPTH(64)
  ) u_2p_flops (
      .clk_i   (clk),
      .errors_o(errors[7]),
      .done_o  (done[7])
  );
  tb_ram2p_inst #(
      .WIDTH(16),
      .DEPTH(1024)
  ) u_2p_16 (
      .clk_i   (clk),
      .errors_o(errors[8]),
      .done_o  (done[8])
  );
  tb_ram2p_inst #(
      .WIDTH(10),
      .DEPTH(1000)
  ) u_2p_narrow (
      .clk_i   (clk),
      .errors_o(errors[9]),
      .done_o  (done[9])
  );
  tb_ram2p_inst #(
      .WIDTH(32),
      .DEPTH(256)
  ) u_2p_32 (
      .clk_i   (clk),
      .errors_o(errors[10]),
      .done_o  (done[10])
  );
  tb_ram2p_inst #(
      .WIDTH(40),
      .DEPTH(700)
  ) u_2p_wide (
      .clk_i   (clk),
      .errors_o(errors[11]),
      .done_o  (done[11])
  );
  tb_ram2p_inst #(
      .WIDTH(32),
      .DEPTH(2048)
  ) u_2p_banks (
      .clk_i   (clk),
      .errors_o(errors[12]),
      .done_o  (done[12])
  );

  initial begin
    int total;
    wait (done.and());
    total = errors.sum();
    if (total == 0) $display("PASS prim_ram");
    else $fatal(1, "FAIL prim_ram: %0d failures", total);
    $finish;
  end
endmodule
