// Cycle and SHAKE-busy counters and the saturating corrected-error count.
module cel_csr_count
  import cel_csr_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // CNT_CTRL and CORR_COUNT writes
    input  logic                     enable_write_i,
    input  logic                     enable_i,
    input  logic                     clear_i,
    input  logic                     sec_write_i,
    // events counted
    input  logic                     shake_busy_i,
    input  logic [COUNT_SOURCES-1:0] sec_i,
    // register values
    output logic                     enable_o,
    output logic [             63:0] cycles_o,
    output logic [             63:0] shake_busy_o,
    output logic [             31:0] sec_count_o
);
  `include "cel_assert.svh"

  logic                     count_enable_q;
  logic                     count_clear_q;
  logic                     busy_q;
  logic [             63:0] cycles_q;
  logic                     cycles_carry_q;  // into bit 32, one cycle late
  logic [             63:0] shake_busy_q;
  logic                     shake_busy_carry_q;
  logic [COUNT_SOURCES-1:0] sec_q;
  logic [    SEC_SUM_W-1:0] sec_sum;
  logic [    SEC_SUM_W-1:0] sec_sum_q;
  logic [             32:0] sec_next;
  logic [             31:0] sec_count_q;
  logic                     sec_write;

  assign sec_write = sec_write_i;

  // Each counter is two 32-bit halves. The carry out of the low half is
  // registered and reaches the high half one cycle later, so for one cycle
  // after the low half wraps the high half still holds its old value.
  logic cycles_step;
  logic shake_busy_step;

  assign cycles_step = count_enable_q;
  assign shake_busy_step = count_enable_q && busy_q;

  // Corrected-error pulses arrive late in the cycle from every unit, so they
  // are registered, and so is their sum, before the saturating add.
  always_comb begin
    sec_sum = '0;
    for (int unsigned i = 0; i < COUNT_SOURCES; i++) sec_sum += SEC_SUM_W'(sec_q[i]);
  end

  assign sec_next = {1'b0, sec_count_q} + 33'(sec_sum_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_enable_q <= 1'b0;
      count_clear_q <= 1'b0;
      busy_q <= 1'b0;
      cycles_q <= '0;
      cycles_carry_q <= 1'b0;
      shake_busy_q <= '0;
      shake_busy_carry_q <= 1'b0;
      sec_q <= '0;
      sec_sum_q <= '0;
      sec_count_q <= '0;
    end else begin
      if (enable_write_i) count_enable_q <= enable_i;
      count_clear_q <= clear_i;
      busy_q <= shake_busy_i;

      if (count_clear_q) begin
        cycles_q <= '0;
        cycles_carry_q <= 1'b0;
        shake_busy_q <= '0;
        shake_busy_carry_q <= 1'b0;
      end else begin
        if (cycles_step) cycles_q[31:0] <= cycles_q[31:0] + 32'd1;
        cycles_carry_q <= cycles_step && (cycles_q[31:0] == '1);
        if (cycles_carry_q) cycles_q[63:32] <= cycles_q[63:32] + 32'd1;

        if (shake_busy_step) shake_busy_q[31:0] <= shake_busy_q[31:0] + 32'd1;
        shake_busy_carry_q <= shake_busy_step && (shake_busy_q[31:0] == '1);
        if (shake_busy_carry_q) shake_busy_q[63:32] <= shake_busy_q[63:32] + 32'd1;
      end

      sec_q <= sec_i;
      sec_sum_q <= sec_sum;

      // an error counted in the clearing cycle is kept
      if (sec_write) sec_count_q <= 32'(sec_sum_q);
      else if (sec_sum_q != '0) sec_count_q <= sec_next[32] ? '1 : sec_next[31:0];
    end
  end

  assign enable_o = count_enable_q;
  assign cycles_o = cycles_q;
  assign shake_busy_o = shake_busy_q;
  assign sec_count_o = sec_count_q;

  `CEL_ASSERT(CountClearZeroes, count_clear_q |=> (cycles_q == '0) && (shake_busy_q == '0))
  // the error count only grows or saturates until firmware writes it
  `CEL_ASSERT(CountSecNoWrap, !sec_write |=> (sec_count_q >= $past(sec_count_q)))
endmodule
