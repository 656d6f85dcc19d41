// APB register file, descriptor table, entropy buffer, alarm and counters.
module cel_csr
  import cel_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // APB4 subordinate
    input  logic                         psel_i,
    input  logic                         penable_i,
    input  logic                         pwrite_i,
    input  logic [APB_ADDR_W-1:0]        paddr_i,
    input  logic [APB_DATA_W-1:0]        pwdata_i,
    input  logic [3:0]                   pstrb_i,
    input  logic [2:0]                   pprot_i,
    output logic                         pready_o,
    output logic [APB_DATA_W-1:0]        prdata_o,
    output logic                         pslverr_o,
    // TRNG words
    input  logic                         entropy_valid_i,
    output logic                         entropy_ready_o,
    input  logic [31:0]                  entropy_data_i,
    input  logic [LC_W-1:0]              lc_state_i,
    output logic                         irq_o,
    output logic                         alarm_o,
    // parameter set of the running job
    input  logic [SET_W-1:0]             job_set_i,
    input  logic                         job_active_i,
    output set_cfg_t                     cfg_o,
    output logic [PARAM_SETS-1:0]        set_loaded_o,
    // descriptor load towards cel_arith
    output logic                         load_valid_o,
    input  logic                         load_ready_i,
    output logic [SET_W-1:0]             load_set_o,
    output set_desc_t                    load_desc_o,
    input  logic                         load_done_i,
    input  logic                         load_ok_i,
    // random and test bytes for seeds and salt
    input  logic                         rng_req_valid_i,
    output logic                         rng_req_ready_o,
    input  rng_req_t                     rng_req_i,
    output logic                         rng_keys_valid_o,
    input  logic                         rng_keys_ready_i,
    output bs_beat_t                     rng_keys_o,
    output logic                         rng_tree_valid_o,
    input  logic                         rng_tree_ready_i,
    output bs_beat_t                     rng_tree_o,
    // ring registers towards cel_jobq
    output logic                         ring_enable_o,
    output logic                         ring_reset_o,
    output logic [AXI_ADDR_W-1:0]        ring_base_o,
    output logic [6:0]                   ring_size_o,
    output logic [RING_IDX_W-1:0]        ring_prod_o,
    output logic [AXI_ADDR_W-1:0]        cpl_base_o,
    output logic [RING_IDX_W-1:0]        cpl_cons_o,
    output logic                         abort_valid_o,
    output logic [RING_IDX_W-1:0]        abort_idx_o,
    output logic [7:0]                   coal_count_o,
    output logic [15:0]                  coal_timer_o,
    input  logic [RING_IDX_W-1:0]        ring_cons_i,
    input  logic [RING_IDX_W-1:0]        cpl_prod_i,
    input  logic                         cpl_irq_i,
    input  logic                         error_irq_i,
    input  logic                         ring_stopped_i,
    // status from the units
    input  logic                         engine_idle_i,
    input  logic                         sweep_done_i,
    input  fault_t                       fault_i,
    input  logic                         fault_valid_i,
    input  logic                         shake_busy_i,
    input  logic                         sec_i,
    // lifecycle change or fault outside a job
    output logic                         lc_change_o,
    output logic                         zeroize_all_o,
    output logic                         quiesce_o,
    output logic                         test_mode_o
);
endmodule
