// SHAKE-128/256 sponge with lockstep shadow state and suspended contexts.
module cel_shake
  import cel_pkg::*;
#(
    parameter int unsigned KECCAK_ROUNDS = KECCAK_ROUNDS_DEFAULT
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           abort_i,
    // commands from cel_seq
    input  logic           seq_cmd_valid_i,
    output logic           seq_cmd_ready_o,
    input  shake_cmd_t     seq_cmd_i,
    output logic           seq_done_o,
    // commands from cel_tree
    input  logic           tree_cmd_valid_i,
    output logic           tree_cmd_ready_o,
    input  shake_cmd_t     tree_cmd_i,
    output logic           tree_done_o,
    // absorb sources
    input  logic           dma_valid_i,
    output logic           dma_ready_o,
    input  bs_beat_t       dma_i,
    input  logic           pack_valid_i,
    output logic           pack_ready_o,
    input  bs_beat_t       pack_i,
    input  logic           tree_valid_i,
    output logic           tree_ready_o,
    input  bs_beat_t       tree_i,
    input  logic           tree_ff_valid_i,
    output logic           tree_ff_ready_o,
    input  ff_beat_t       tree_ff_i,
    input  logic           key_secret_valid_i,
    output logic           key_secret_ready_o,
    input  bs_beat_t       key_secret_i,
    input  logic           key_public_valid_i,
    output logic           key_public_ready_o,
    input  bs_beat_t       key_public_i,
    // squeeze sinks
    output logic           fifo_p_valid_o,
    input  logic           fifo_p_ready_i,
    output bs_beat_t       fifo_p_o,
    output logic           fifo_z_valid_o,
    input  logic           fifo_z_ready_i,
    output bs_beat_t       fifo_z_o,
    output logic           fifo_c_valid_o,
    input  logic           fifo_c_ready_i,
    output bs_beat_t       fifo_c_o,
    output logic           tree_sqz_valid_o,
    input  logic           tree_sqz_ready_i,
    output bs_beat_t       tree_sqz_o,
    output logic           keys_sqz_valid_o,
    input  logic           keys_sqz_ready_i,
    output bs_beat_t       keys_sqz_o,
    // status
    output logic           busy_o,
    output logic           fault_o
);
endmodule
