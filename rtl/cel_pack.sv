// Element packing into byte streams and the signature parser.
module cel_pack
  import cel_pkg::*;
#(
    parameter int unsigned PATHS = PATHS_DEFAULT
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     abort_i,
    input  set_cfg_t                 cfg_i,
    // commands from cel_seq
    input  logic                     cmd_valid_i,
    output logic                     cmd_ready_o,
    input  pack_cmd_t                cmd_i,
    output logic                     done_o,
    output logic                     invalid_o,
    output logic                     invalid_n_o,        // complement of invalid_o
    // bytes read by the DMA
    input  logic                     in_valid_i,
    output logic                     in_ready_o,
    input  bs_beat_t                 in_i,
    // parser outputs
    output logic                     tree_valid_o,
    input  logic                     tree_ready_i,
    output bs_beat_t                 tree_o,
    output logic                     keys_valid_o,
    input  logic                     keys_ready_i,
    output bs_beat_t                 keys_o,
    output logic                     keys_elem_valid_o,
    input  logic                     keys_elem_ready_i,
    output es_beat_t                 keys_elem_o,
    output logic                     arith_valid_o,
    input  logic                     arith_ready_i,
    output es_beat_t                 arith_o,
    output logic                     mat_valid_o,
    input  logic                     mat_ready_i,
    output es_beat_t                 mat_o,
    // packer sections
    input  logic                     arith_s_valid_i,
    output logic                     arith_s_ready_o,
    input  es_beat_t                 arith_s_i,
    input  logic                     arith_y_valid_i,
    output logic                     arith_y_ready_o,
    input  es_beat_t                 arith_y_i,
    input  elem_t     [   MAX_N-1:0] mat_v_i,
    input  logic      [DIGEST_W-1:0] salt_verify_i,
    input  logic      [DIGEST_W-1:0] salt_sign_i,
    input  logic                     tree_in_valid_i,
    output logic                     tree_in_ready_o,
    input  bs_beat_t                 tree_in_i,
    input  logic                     key_pk_valid_i,
    output logic                     key_pk_ready_o,
    input  bs_beat_t                 key_pk_i,
    input  logic                     key_s_valid_i,
    output logic                     key_s_ready_o,
    input  es_beat_t                 key_s_i,
    // packed output, towards the shake to core cmd.core
    output logic      [   PATHS-1:0] shake_valid_o,
    input  logic      [   PATHS-1:0] shake_ready_i,
    output bs_beat_t                 shake_o,
    output logic                     dma_valid_o,
    input  logic                     dma_ready_i,
    output bs_beat_t                 dma_o
);
  `include "cel_assert.svh"

  localparam int unsigned CMD_DEPTH = 2;

  // COMMAND QUEUES
  logic to_packer;
  logic parse_in_ready;
  logic parse_valid;
  logic parse_ready;
  pack_cmd_t parse_cmd;
  logic emit_in_ready;
  logic emit_valid;
  logic emit_ready;
  pack_cmd_t emit_cmd;

  assign to_packer   = (cmd_i.op == PK_EMIT);
  assign cmd_ready_o = abort_i || (to_packer ? emit_in_ready : parse_in_ready);

  cel_fifo #(
      .WIDTH($bits(pack_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_parse_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort_i),
      .in_valid_i (cmd_valid_i && !to_packer && !abort_i),
      .in_ready_o (parse_in_ready),
      .in_data_i  (cmd_i),
      .out_valid_o(parse_valid),
      .out_ready_i(parse_ready),
      .out_data_o (parse_cmd),
      .level_o    ()
  );

  cel_fifo #(
      .WIDTH($bits(pack_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_emit_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort_i),
      .in_valid_i (cmd_valid_i && to_packer && !abort_i),
      .in_ready_o (emit_in_ready),
      .in_data_i  (cmd_i),
      .out_valid_o(emit_valid),
      .out_ready_i(emit_ready),
      .out_data_o (emit_cmd),
      .level_o    ()
  );

  // PARSER
  logic parse_done;

  cel_pack_parse u_parse (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (abort_i),
      .cfg_i            (cfg_i),
      .cmd_valid_i      (parse_valid),
      .cmd_ready_o      (parse_ready),
      .cmd_i            (parse_cmd),
      .done_o           (parse_done),
      .invalid_o        (invalid_o),
      .invalid_n_o      (invalid_n_o),
      .in_valid_i       (in_valid_i),
      .in_ready_o       (in_ready_o),
      .in_i             (in_i),
      .tree_valid_o     (tree_valid_o),
      .tree_ready_i     (tree_ready_i),
      .tree_o           (tree_o),
      .keys_valid_o     (keys_valid_o),
      .keys_ready_i     (keys_ready_i),
      .keys_o           (keys_o),
      .keys_elem_valid_o(keys_elem_valid_o),
      .keys_elem_ready_i(keys_elem_ready_i),
      .keys_elem_o      (keys_elem_o),
      .arith_valid_o    (arith_valid_o),
      .arith_ready_i    (arith_ready_i),
      .arith_o          (arith_o),
      .mat_valid_o      (mat_valid_o),
      .mat_ready_i      (mat_ready_i),
      .mat_o            (mat_o)
  );

  // PACKER
  logic emit_done;

  cel_pack_emit #(
      .PATHS(PATHS)
  ) u_emit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .abort_i        (abort_i),
      .cfg_i          (cfg_i),
      .cmd_valid_i    (emit_valid),
      .cmd_ready_o    (emit_ready),
      .cmd_i          (emit_cmd),
      .done_o         (emit_done),
      .done_ready_i   (!parse_done),
      .arith_s_valid_i(arith_s_valid_i),
      .arith_s_ready_o(arith_s_ready_o),
      .arith_s_i      (arith_s_i),
      .arith_y_valid_i(arith_y_valid_i),
      .arith_y_ready_o(arith_y_ready_o),
      .arith_y_i      (arith_y_i),
      .mat_v_i        (mat_v_i),
      .salt_verify_i  (salt_verify_i),
      .salt_sign_i    (salt_sign_i),
      .tree_in_valid_i(tree_in_valid_i),
      .tree_in_ready_o(tree_in_ready_o),
      .tree_in_i      (tree_in_i),
      .key_pk_valid_i (key_pk_valid_i),
      .key_pk_ready_o (key_pk_ready_o),
      .key_pk_i       (key_pk_i),
      .key_s_valid_i  (key_s_valid_i),
      .key_s_ready_o  (key_s_ready_o),
      .key_s_i        (key_s_i),
      .shake_valid_o  (shake_valid_o),
      .shake_ready_i  (shake_ready_i),
      .shake_o        (shake_o),
      .dma_valid_o    (dma_valid_o),
      .dma_ready_i    (dma_ready_i),
      .dma_o          (dma_o)
  );

  // The parser reports first, and the packer holds its done for a cycle.
  assign done_o = parse_done || emit_done;

  // ASSERTIONS
  `CEL_ASSERT(OneDone, !(parse_done && emit_done))
endmodule
