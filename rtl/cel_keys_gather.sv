// Gathers syndrome elements from element beats into words of four.
module cel_keys_gather
  import cel_pkg::*;
#(
    parameter int unsigned S_PER_WORD = 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // a store of s runs, and its last element has been taken
    input  logic                          active_i,
    input  logic                          left_zero_i,
    input  logic                          take_i,
    input  elem_t [   ELEMS_PER_BEAT-1:0] elem_i,
    input  logic  [            EPB_W-1:0] count_i,
    // a word leaves this cycle, unheld elements zero
    output logic                          write_o,
    output logic  [S_PER_WORD*ELEM_W-1:0] word_o,
    output logic                          empty_o
);
  `include "cel_assert.svh"

  localparam int unsigned GATHER = 2 * S_PER_WORD - 1;

  elem_t [GATHER-1:0] gather_q;
  elem_t [GATHER-1:0] gather_d;
  logic  [       2:0] gathered_q;
  logic  [       2:0] gathered_d;

  always_comb begin
    elem_t [GATHER-1:0] shifted;
    logic  [       2:0] kept;

    // a word leaves once four elements are held, or the rest at the end
    write_o = active_i && ((gathered_q >= 3'(S_PER_WORD)) || (left_zero_i && (gathered_q != '0)));
    shifted = gather_q;
    kept = gathered_q;
    if (write_o) begin
      for (int unsigned j = 0; j < GATHER; j++) begin
        shifted[j] = (j + S_PER_WORD < GATHER) ? gather_q[j+S_PER_WORD] : '0;
      end
      kept = (gathered_q >= 3'(S_PER_WORD)) ? gathered_q - 3'(S_PER_WORD) : '0;
    end

    gather_d   = shifted;
    gathered_d = kept;
    if (take_i) begin
      for (int unsigned j = 0; j < GATHER; j++) begin
        for (int unsigned e = 0; e < ELEMS_PER_BEAT; e++) begin
          if ((3'(j) == kept + 3'(e)) && (3'(e) < count_i)) gather_d[j] = elem_i[e];
        end
      end
      gathered_d = kept + 3'(count_i);
    end
    if (!active_i) begin
      gather_d   = '0;
      gathered_d = '0;
    end
  end

  always_comb begin
    word_o = '0;
    for (int unsigned e = 0; e < S_PER_WORD; e++) begin
      if (3'(e) < gathered_q) word_o[e*ELEM_W+:ELEM_W] = gather_q[e];
    end
  end

  assign empty_o = (gathered_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_q   <= '0;
      gathered_q <= '0;
    end else begin
      gather_q   <= gather_d;
      gathered_q <= gathered_d;
    end
  end

  `CEL_ASSERT(KeysGatherTakeFits,
              take_i |-> (32'(gathered_q) + 32'(count_i) <= GATHER + S_PER_WORD))
endmodule
