// Element packing into byte streams and the signature parser.
module cel_pack
  import cel_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      abort_i,
    input  set_cfg_t                  cfg_i,
    // commands from cel_seq
    input  logic                      cmd_valid_i,
    output logic                      cmd_ready_o,
    input  pack_cmd_t                 cmd_i,
    output logic                      done_o,
    output logic                      invalid_o,
    // bytes read by the DMA
    input  logic                      in_valid_i,
    output logic                      in_ready_o,
    input  bs_beat_t                  in_i,
    // parser outputs
    output logic                      tree_valid_o,
    input  logic                      tree_ready_i,
    output bs_beat_t                  tree_o,
    output logic                      keys_valid_o,
    input  logic                      keys_ready_i,
    output bs_beat_t                  keys_o,
    output logic                      keys_elem_valid_o,
    input  logic                      keys_elem_ready_i,
    output es_beat_t                  keys_elem_o,
    output logic                      arith_valid_o,
    input  logic                      arith_ready_i,
    output es_beat_t                  arith_o,
    output logic                      mat_valid_o,
    input  logic                      mat_ready_i,
    output es_beat_t                  mat_o,
    // packer sections
    input  logic                      arith_s_valid_i,
    output logic                      arith_s_ready_o,
    input  es_beat_t                  arith_s_i,
    input  logic                      arith_y_valid_i,
    output logic                      arith_y_ready_o,
    input  es_beat_t                  arith_y_i,
    input  elem_t      [MAX_N-1:0]    mat_v_i,
    input  logic       [DIGEST_W-1:0] salt_verify_i,
    input  logic       [DIGEST_W-1:0] salt_sign_i,
    input  logic                      tree_in_valid_i,
    output logic                      tree_in_ready_o,
    input  bs_beat_t                  tree_in_i,
    // packed output
    output logic                      shake_valid_o,
    input  logic                      shake_ready_i,
    output bs_beat_t                  shake_o,
    output logic                      dma_valid_o,
    input  logic                      dma_ready_i,
    output bs_beat_t                  dma_o
);
endmodule
