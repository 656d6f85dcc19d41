// Microcoded job sequencer for KeyGen, Sign, Verify and the slot jobs.
module cel_seq
  import cel_pkg::*;
#(
    parameter int unsigned KEY_SLOTS = KEY_SLOTS_DEFAULT
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // jobs from cel_jobq
    input  logic                       job_valid_i,
    output logic                       job_ready_o,
    input  job_t                       job_i,
    input  logic                       abort_i,
    output logic                       result_valid_o,
    input  logic                       result_ready_i,
    output job_result_t                result_o,
    // parameter sets and random bytes from cel_csr
    output logic [SET_W-1:0]           job_set_o,
    output logic                       job_active_o,
    input  set_cfg_t                   cfg_i,
    input  logic [PARAM_SETS-1:0]      set_loaded_i,
    input  logic                       lc_change_i,
    input  logic                       test_mode_i,
    output logic                       rng_req_valid_o,
    input  logic                       rng_req_ready_i,
    output rng_req_t                   rng_req_o,
    // every unit stops its command and drops its streams
    output logic                       unit_abort_o,
    // cel_keys
    output logic                       key_cmd_valid_o,
    input  logic                       key_cmd_ready_i,
    output key_cmd_t                   key_cmd_o,
    input  logic                       key_done_i,
    input  slot_info_t [KEY_SLOTS-1:0] slot_info_i,
    input  logic [DIGEST_W-1:0]        seed_pk_i,
    // cel_shake
    output logic                       shake_cmd_valid_o,
    input  logic                       shake_cmd_ready_i,
    output shake_cmd_t                 shake_cmd_o,
    input  logic                       shake_done_i,
    // cel_sample
    output logic                       sample_cmd_valid_o,
    input  logic                       sample_cmd_ready_i,
    output sample_cmd_t                sample_cmd_o,
    input  logic                       sample_done_i,
    input  logic [MAX_T-1:0]           chall2_i,
    // cel_arith
    output logic                       arith_cmd_valid_o,
    input  logic                       arith_cmd_ready_i,
    output arith_cmd_t                 arith_cmd_o,
    input  logic                       arith_done_i,
    // cel_mat
    output logic                       mat_cmd_valid_o,
    input  logic                       mat_cmd_ready_i,
    output mat_cmd_t                   mat_cmd_o,
    input  logic                       mat_done_i,
    input  logic                       mat_tag_hit_i,
    // cel_tree
    output logic                       tree_cmd_valid_o,
    input  logic                       tree_cmd_ready_i,
    output tree_cmd_t                  tree_cmd_o,
    input  logic                       tree_done_i,
    input  logic                       tree_equal_i,
    // cel_pack
    output logic                       pack_cmd_valid_o,
    input  logic                       pack_cmd_ready_i,
    output pack_cmd_t                  pack_cmd_o,
    input  logic                       pack_done_i,
    input  logic                       pack_invalid_i,
    // cel_dma data transfers
    output logic                       rd_cmd_valid_o,
    input  logic                       rd_cmd_ready_i,
    output dma_read_cmd_t              rd_cmd_o,
    input  logic                       rd_done_i,
    input  logic                       rd_error_i,
    output logic                       wr_cmd_valid_o,
    input  logic                       wr_cmd_ready_i,
    output dma_write_cmd_t             wr_cmd_o,
    input  logic                       wr_done_i,
    input  logic                       wr_error_i,
    input  logic                       wr_idle_i,
    // faults
    input  fault_t                     unit_fault_i,
    output logic                       fault_valid_o,
    output fault_t                     fault_o,
    output logic                       idle_o
);
endmodule
