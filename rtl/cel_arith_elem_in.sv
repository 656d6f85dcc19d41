// Holds up to two element beats and hands out their elements in order, up to one beat a cycle.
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
    input  logic     [         EPB_W-1:0] take_i
);
  `include "cel_assert.svh"

  localparam int unsigned DEPTH = 2 * ELEMS_PER_BEAT;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [COUNT_W-1:0] count_q, count_d;
  elem_t [DEPTH-1:0] elem_q, elem_d, joined;
  logic load;

  // Ready depends on the held count alone, so it does not wait on the consumer's take.
  assign in_ready_o = clear_i || (count_q <= COUNT_W'(ELEMS_PER_BEAT));
  assign load = in_valid_i && in_ready_o && !clear_i;

  // The new beat joins behind the held elements before the take shifts them out, so the
  // take drives one shift of the joined elements.
  always_comb begin
    joined = elem_q;
    if (load) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        for (int unsigned j = 0; j < ELEMS_PER_BEAT; j++) begin
          if ((j < 32'(in_i.count)) && (i == 32'(count_q) + j)) joined[i] = in_i.elem[j];
        end
      end
    end
    elem_d = joined;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (i + 32'(take_i) < DEPTH) elem_d[i] = joined[i+32'(take_i)];
    end
    count_d = count_q + (load ? COUNT_W'(in_i.count) : '0) - COUNT_W'(take_i);
    if (clear_i) count_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    elem_q <= elem_d;
  end

  assign avail_o = (count_q > COUNT_W'(ELEMS_PER_BEAT)) ? EPB_W'(ELEMS_PER_BEAT) : EPB_W'(count_q);
  assign elem_o  = elem_q[ELEMS_PER_BEAT-1:0];

  `CEL_ASSERT(ElemTakeAvail, take_i <= avail_o)
  `CEL_ASSERT(
      ElemBeatCount,
      (in_valid_i && in_ready_o) |-> ((in_i.count != '0) && (in_i.count <= EPB_W'(ELEMS_PER_BEAT))))
  `CEL_ASSERT(ElemCountRange, count_q <= COUNT_W'(DEPTH))
  `CEL_ASSERT(ElemBeatKnown, (in_valid_i && in_ready_o) |-> !$isunknown(in_i))
endmodule
