// Squeeze FIFOs, rejection samplers and the Fisher-Yates challenge sampler.
module cel_sample
  import cel_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              abort_i,
    input  set_cfg_t          cfg_i,
    // commands from cel_seq
    input  logic              cmd_valid_i,
    output logic              cmd_ready_o,
    input  sample_cmd_t       cmd_i,
    output logic              done_o,
    // squeezed bytes from cel_shake
    input  logic              fifo_p_valid_i,
    output logic              fifo_p_ready_o,
    input  bs_beat_t          fifo_p_i,
    input  logic              fifo_z_valid_i,
    output logic              fifo_z_ready_o,
    input  bs_beat_t          fifo_z_i,
    input  logic              fifo_c_valid_i,
    output logic              fifo_c_ready_o,
    input  bs_beat_t          fifo_c_i,
    // sampled elements
    output logic              fp_arith_valid_o,
    input  logic              fp_arith_ready_i,
    output es_beat_t          fp_arith_o,
    output logic              fp_mat_valid_o,
    input  logic              fp_mat_ready_i,
    output es_beat_t          fp_mat_o,
    output logic              fz_arith_valid_o,
    input  logic              fz_arith_ready_i,
    output es_beat_t          fz_arith_o,
    output logic              fz_mat_valid_o,
    input  logic              fz_mat_ready_i,
    output es_beat_t          fz_mat_o,
    // chall2, valid from the SMP_CHALL2 done until the next SMP_CHALL2
    output logic [MAX_T-1:0]  chall2_o,
    output logic              fault_o
);
endmodule
