// Squeeze FIFO of 64-bit words with a companion FIFO for the last flags, both checked.
module cel_sample_fifo
  import cel_pkg::*;
#(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WORD_W = 64
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  bs_beat_t              in_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output logic     [WORD_W-1:0] out_data_o,
    output logic                  out_last_o,
    output logic                  error_o
);
  `include "cel_assert.svh"

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  // The word array is kept at 4 Kbit so that it stays in flops, and the byte
  // count is not stored because the budget gives the length of the final word.
  logic flag_in_ready;
  logic flag_out_valid;
  logic word_out_valid;
  logic take;
  logic [LEVEL_W-1:0] word_level;
  logic [LEVEL_W-1:0] flag_level;
  logic word_error;
  logic flag_error;

  // A word is offered only while both heads pass their parity, so the two
  // queues pop together.
  assign out_valid_o = word_out_valid && flag_out_valid;
  assign take = out_valid_o && out_ready_i;

  cel_sample_queue #(
      .WIDTH  (WORD_W),
      .DEPTH  (DEPTH),
      .GROUP_W(8)
  ) u_words (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_i.data),
      .out_valid_o(word_out_valid),
      .out_ready_i(take),
      .out_data_o (out_data_o),
      .level_o    (word_level),
      .error_o    (word_error)
  );

  cel_sample_queue #(
      .WIDTH  (1),
      .DEPTH  (DEPTH),
      .GROUP_W(1)
  ) u_flags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (flag_in_ready),
      .in_data_i  (in_i.last),
      .out_valid_o(flag_out_valid),
      .out_ready_i(take),
      .out_data_o (out_last_o),
      .level_o    (flag_level),
      .error_o    (flag_error)
  );

  assign error_o = word_error || flag_error;

  `CEL_ASSERT(
      SqueezeFifoLockstep,
      error_o || ((word_level == flag_level) && (in_ready_o == flag_in_ready) && (word_out_valid == flag_out_valid)))
  `CEL_ASSERT(
      SqueezeFifoFullBeats,
      in_valid_i |-> (in_i.nbytes != '0) && (in_i.nbytes <= 4'd8) && (in_i.last || (in_i.nbytes == 4'd8)))
endmodule
