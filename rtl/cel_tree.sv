// Seed and Merkle trees, reference trees, salt and digest registers.
module cel_tree
  import cel_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 abort_i,
    input  set_cfg_t             cfg_i,
    // commands from cel_seq
    input  logic                 cmd_valid_i,
    output logic                 cmd_ready_o,
    input  tree_cmd_t            cmd_i,
    output logic                 done_o,
    output logic                 equal_o,
    // own sponge commands
    output logic                 shake_cmd_valid_o,
    input  logic                 shake_cmd_ready_i,
    output shake_cmd_t           shake_cmd_o,
    input  logic                 shake_done_i,
    // bytes parsed from the signature
    input  logic                 pack_valid_i,
    output logic                 pack_ready_o,
    input  bs_beat_t             pack_i,
    // seed and salt bytes for Sign
    input  logic                 rng_valid_i,
    output logic                 rng_ready_o,
    input  bs_beat_t             rng_i,
    // squeezed bytes
    input  logic                 sqz_valid_i,
    output logic                 sqz_ready_o,
    input  bs_beat_t             sqz_i,
    // absorb streams towards cel_shake
    output logic                 abs_valid_o,
    input  logic                 abs_ready_i,
    output bs_beat_t             abs_o,
    output logic                 ff_valid_o,
    input  logic                 ff_ready_i,
    output ff_beat_t             ff_o,
    // byte stream towards cel_pack
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output bs_beat_t             out_o,
    input  logic [MAX_T-1:0]     chall2_i,
    output logic [DIGEST_W-1:0]  salt_verify_o,
    output logic [DIGEST_W-1:0]  salt_sign_o,
    output logic                 sweep_done_o,
    output logic                 fault_o,
    output logic                 sec_o
);
endmodule
