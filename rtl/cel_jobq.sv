// Job ring fetch and prefetch, in-order completion ring and interrupt coalescing.
module cel_jobq
  import cel_pkg::*;
#(
    parameter int unsigned DESC_PREFETCH = DESC_PREFETCH_DEFAULT
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // ring registers from cel_csr
    input  logic                    enable_i,
    input  logic                    ring_reset_i,
    input  logic [AXI_ADDR_W-1:0]   ring_base_i,
    input  logic [6:0]              ring_size_i,
    input  logic [RING_IDX_W-1:0]   ring_prod_i,
    input  logic [AXI_ADDR_W-1:0]   cpl_base_i,
    input  logic [RING_IDX_W-1:0]   cpl_cons_i,
    input  logic                    abort_valid_i,
    input  logic [RING_IDX_W-1:0]   abort_idx_i,
    input  logic [7:0]              coal_count_i,
    input  logic [15:0]             coal_timer_i,
    output logic [RING_IDX_W-1:0]   ring_cons_o,
    output logic [RING_IDX_W-1:0]   cpl_prod_o,
    output logic                    cpl_irq_o,
    output logic                    error_irq_o,
    output logic                    stopped_o,
    output logic                    idle_o,
    // descriptor reads
    output logic                    desc_cmd_valid_o,
    input  logic                    desc_cmd_ready_i,
    output dma_read_cmd_t           desc_cmd_o,
    input  logic                    desc_valid_i,
    output logic                    desc_ready_o,
    input  bs_beat_t                desc_i,
    input  logic                    desc_done_i,
    input  logic                    desc_error_i,
    // completion writes
    output logic                    cpl_cmd_valid_o,
    input  logic                    cpl_cmd_ready_i,
    output dma_write_cmd_t          cpl_cmd_o,
    output logic                    cpl_valid_o,
    input  logic                    cpl_ready_i,
    output bs_beat_t                cpl_o,
    input  logic                    cpl_done_i,
    input  logic                    cpl_error_i,
    input  logic                    wr_idle_i,
    // jobs to cel_seq
    output logic                    job_valid_o,
    input  logic                    job_ready_i,
    output job_t                    job_o,
    output logic                    abort_o,
    input  logic                    result_valid_i,
    output logic                    result_ready_o,
    input  job_result_t             result_i
);
endmodule
