// Holds one element beat and hands out its elements in order, any number per cycle.
module cel_arith_elem_in
  import cel_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          in_valid_i,
    output logic                          in_ready_o,
    input  es_beat_t                      in_i,
    output logic     [         EPB_W-1:0] avail_o,
    output elem_t    [ELEMS_PER_BEAT-1:0] elem_o,
    output logic                          last_o,
    input  logic     [         EPB_W-1:0] take_i
);
  `include "cel_assert.svh"

  logic [EPB_W-1:0] count_q, count_d;
  logic last_q, last_d;
  elem_t [ELEMS_PER_BEAT-1:0] elem_q, elem_d;
  logic load;

  assign in_ready_o = clear_i || (count_q == take_i);
  assign load = in_valid_i && in_ready_o && !clear_i;

  always_comb begin
    count_d = count_q - take_i;
    last_d  = last_q;
    elem_d  = elem_q;
    for (int unsigned i = 0; i < ELEMS_PER_BEAT; i++) begin
      if (i + 32'(take_i) < ELEMS_PER_BEAT) elem_d[i] = elem_q[i+32'(take_i)];
    end
    if (load) begin
      count_d = in_i.count;
      last_d  = in_i.last;
      elem_d  = in_i.elem;
    end
    if (clear_i) begin
      count_d = '0;
      last_d  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      last_q  <= 1'b0;
    end else begin
      count_q <= count_d;
      last_q  <= last_d;
    end
  end

  always_ff @(posedge clk_i) begin
    elem_q <= elem_d;
  end

  assign avail_o = count_q;
  assign elem_o  = elem_q;
  assign last_o  = last_q;

  `CEL_ASSERT(ElemTakeAvail, take_i <= count_q)
  `CEL_ASSERT(
      ElemBeatCount,
      (in_valid_i && in_ready_o) |-> ((in_i.count != '0) && (in_i.count <= EPB_W'(ELEMS_PER_BEAT))))
endmodule
