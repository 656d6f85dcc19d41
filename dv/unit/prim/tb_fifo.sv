// FIFO under random traffic, clears and a mid-traffic reset, against a queue.
module tb_fifo_inst #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk_i,
    output int   errors_o,
    output bit   done_o
);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic in_valid = 1'b0;
  logic in_ready;
  logic [WIDTH-1:0] in_data = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  logic [WIDTH-1:0] out_data;
  logic [LEVEL_W-1:0] level;

  cel_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .clear_i    (clear),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .level_o    (level)
  );

  logic [WIDTH-1:0] model[$];
  int errors = 0;
  int unsigned pushes = 0;
  int unsigned pops = 0;
  int unsigned full_cycles = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] value;
    for (int unsigned b = 0; b < WIDTH; b += 32) value[b+:32] = $urandom;
    return value[WIDTH-1:0];
  endfunction

  task automatic fail(input string what);
    if (errors < 10) $error("depth %0d width %0d at %0t: %s", DEPTH, WIDTH, $time, what);
    errors++;
  endtask

  initial begin
    int unsigned push_pct;
    int unsigned pop_pct;
    done_o = 1'b0;
    repeat (2) @(posedge clk_i);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // traffic mix changes every 500 cycles: filling, draining or balanced
      if (cycle % 500 == 0) begin
        unique case ($urandom_range(
            2
        ))
          0: begin
            push_pct = 90;
            pop_pct  = 20;
          end
          1: begin
            push_pct = 20;
            pop_pct  = 90;
          end
          default: begin
            push_pct = 60;
            pop_pct  = 60;
          end
        endcase
      end

      @(negedge clk_i);
      if (rst_n) begin
        if (out_valid !== (model.size() != 0)) fail("out_valid differs from the model");
        if (in_ready !== (model.size() < DEPTH)) fail("in_ready differs from the model");
        if (level !== LEVEL_W'(model.size())) fail("level differs from the model");
        if (out_valid && model.size() != 0 && out_data !== model[0]) fail("head word differs");
        if (model.size() == DEPTH) full_cycles++;
      end
      in_valid <= ($urandom_range(99) < push_pct);
      in_data <= random_word();
      out_ready <= ($urandom_range(99) < pop_pct);
      clear <= ($urandom_range(999) == 0);

      // one reset in the middle of the traffic
      if (cycle == CYCLES / 2) rst_n <= 1'b0;
      if (cycle == CYCLES / 2 + 2) rst_n <= 1'b1;

      @(posedge clk_i);
      if (!rst_n) begin
        model.delete();
      end else if (clear) begin
        model.delete();
      end else begin
        if (out_valid && out_ready) begin
          void'(model.pop_front());
          pops++;
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
          pushes++;
        end
      end
    end

    if (full_cycles == 0) fail("never full");
    if (pops < CYCLES / 10) fail("too few pops");
    $display("depth %0d width %0d: %0d pushes, %0d pops, %0d full cycles, %0d failures", DEPTH,
             WIDTH, pushes, pops, full_cycles, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end
endmodule

module tb;
  localparam int unsigned CONFIGS = 5;
  logic clk = 1'b0;
  always #5 clk = ~clk;

  int errors[CONFIGS];
  bit done  [CONFIGS];

  tb_fifo_inst #(
      .WIDTH(8),
      .DEPTH(1)
  ) u_d1 (
      .clk_i   (clk),
      .errors_o(errors[0]),
      .done_o  (done[0])
  );
  tb_fifo_inst #(
      .WIDTH(8),
      .DEPTH(2)
  ) u_d2 (
      .clk_i   (clk),
      .errors_o(errors[1]),
      .done_o  (done[1])
  );
  tb_fifo_inst #(
      .WIDTH(64),
      .DEPTH(4)
  ) u_d4 (
      .clk_i   (clk),
      .errors_o(errors[2]),
      .done_o  (done[2])
  );
  tb_fifo_inst #(
      .WIDTH(13),
      .DEPTH(5)
  ) u_d5 (
      .clk_i   (clk),
      .errors_o(errors[3]),
      .done_o  (done[3])
  );
  tb_fifo_inst #(
      .WIDTH(32),
      .DEPTH(16)
  ) u_d16 (
      .clk_i   (clk),
      .errors_o(errors[4]),
      .done_o  (done[4])
  );

  initial begin
    int total;
    wait (done.and());
    total = errors.sum();
    if (total == 0) $display("PASS prim_fifo");
    else $fatal(1, "FAIL prim_fifo: %0d failures", total);
    $finish;
  end
endmodule
