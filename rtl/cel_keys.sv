// Key slots with use policy, SECDED storage and zeroization.
module cel_keys
  import cel_pkg::*;
#(
    parameter int unsigned KEY_SLOTS = KEY_SLOTS_DEFAULT
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       abort_i,
    input  set_cfg_t                   cfg_i,
    // commands from cel_seq
    input  logic                       cmd_valid_i,
    output logic                       cmd_ready_o,
    input  key_cmd_t                   cmd_i,
    output logic                       done_o,
    // every slot erased, from cel_csr (lifecycle change or fault outside a job)
    input  logic                       zeroize_all_i,
    output slot_info_t [KEY_SLOTS-1:0] slot_info_o,
    // public key from the parser
    input  logic                       pack_valid_i,
    output logic                       pack_ready_o,
    input  bs_beat_t                   pack_i,
    input  logic                       pack_elem_valid_i,
    output logic                       pack_elem_ready_o,
    input  es_beat_t                   pack_elem_i,
    // KEYGEN inputs: seed_sk bytes, squeezed seed_pk, computed s
    input  logic                       seed_valid_i,
    output logic                       seed_ready_o,
    input  bs_beat_t                   seed_i,
    input  logic                       sqz_valid_i,
    output logic                       sqz_ready_o,
    input  bs_beat_t                   sqz_i,
    input  logic                       s_valid_i,
    output logic                       s_ready_o,
    input  es_beat_t                   s_i,
    // outputs
    output logic                       secret_valid_o,
    input  logic                       secret_ready_i,
    output bs_beat_t                   secret_o,
    output logic                       public_valid_o,
    input  logic                       public_ready_i,
    output bs_beat_t                   public_o,
    output logic                       s_valid_o,
    input  logic                       s_ready_i,
    output es_beat_t                   s_o,
    output logic [DIGEST_W-1:0]        seed_pk_o,
    output logic                       sweep_done_o,
    output logic                       fault_o,
    output logic                       sec_o
);
endmodule
