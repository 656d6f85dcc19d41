// Celandine-PQC signature engine top level.
module cel_top
  import cel_pkg::*;
#(
    parameter int unsigned LANES = LANES_DEFAULT,
    parameter int unsigned KECCAK_ROUNDS = KECCAK_ROUNDS_DEFAULT,
    parameter int unsigned KEY_SLOTS = KEY_SLOTS_DEFAULT,
    parameter int unsigned DESC_PREFETCH = DESC_PREFETCH_DEFAULT,
    parameter int unsigned PATHS = PATHS_DEFAULT
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // APB4 subordinate
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,
    // AXI4 manager
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,
    // TRNG
    input  logic                  entropy_valid_i,
    output logic                  entropy_ready_o,
    input  logic [          31:0] entropy_data_i,
    // lifecycle, interrupt and alarm
    input  logic [      LC_W-1:0] lc_state_i,
    output logic                  irq_o,
    output logic                  alarm_o
);
  `include "cel_assert.svh"

  // ---------------------------------------------------------------------------
  // SHARED STATE
  // ---------------------------------------------------------------------------
  set_cfg_t                                                            cfg;
  logic                     [     SET_W-1:0]                           job_set;
  logic                                                                job_active;
  logic                     [PARAM_SETS-1:0]                           set_loaded;
  logic                                                                unit_abort;
  logic                                                                lc_change;
  logic                                                                zeroize_all;
  logic                                                                quiesce;
  logic                                                                test_mode;
  logic                     [     MAX_T-1:0]                           chall2;
  logic                                                                seq_idle;
  logic                                                                dma_idle;
  logic                                                                bus_stall;
  logic                                                                abandoned;
  logic                                                [  BOUND_W-1:0] bus_bound;
  logic                                                                rng_starved;
  logic                                                                rng_fault;
  logic                                                                jobq_idle;
  fault_t                                                              unit_fault;
  fault_t                                                              seq_fault;
  logic                                                                seq_fault_valid;
  logic                                                                seq_corrected;
  logic                                                                seq_zeroize_outside;
  logic                                                                jobq_corrected;
  logic                                                                jobq_record_fault;

  // ---------------------------------------------------------------------------
  // JOB QUEUE AND DMA SIGNALS
  // ---------------------------------------------------------------------------
  logic                                                                ring_enable;
  logic                                                                ring_reset;
  logic                     [AXI_ADDR_W-1:0]                           ring_base;
  logic                     [           6:0]                           ring_size;
  logic                     [RING_IDX_W-1:0]                           ring_prod;
  logic                     [AXI_ADDR_W-1:0]                           cpl_base;
  logic                     [RING_IDX_W-1:0]                           cpl_cons;
  logic                                                                abort_valid;
  logic                     [RING_IDX_W-1:0]                           abort_idx;
  logic                     [           7:0]                           coal_count;
  logic                     [          15:0]                           coal_timer;
  logic                     [RING_IDX_W-1:0]                           ring_cons;
  logic                     [RING_IDX_W-1:0]                           cpl_prod;
  logic                                                                cpl_irq;
  logic                                                                error_irq;
  logic                                                                ring_stopped;

  logic                                                                desc_cmd_valid;
  logic                                                                desc_cmd_ready;
  dma_read_cmd_t                                                       desc_cmd;
  logic                                                                desc_valid;
  logic                                                                desc_ready;
  bs_beat_t                                                            desc_beat;
  logic                                                                desc_done;
  logic                                                                desc_error;
  logic                                                                cpl_cmd_valid;
  logic                                                                cpl_cmd_ready;
  dma_write_cmd_t                                                      cpl_cmd;
  logic                                                                cpl_valid;
  logic                                                                cpl_ready;
  bs_beat_t                                                            cpl_beat;
  logic                                                                cpl_done;
  logic                                                                cpl_error;
  logic                                                                wr_idle;
  logic                                                                dma_bus_error;

  logic                                                                job_valid;
  logic                                                                job_ready;
  job_t                                                                job;
  logic                                                                job_abort;
  logic                                                                job_bus_error;
  logic                                                                result_valid;
  logic                                                                result_ready;
  job_result_t                                                         result;

  logic                                                                rd_cmd_valid;
  logic                                                                rd_cmd_ready;
  dma_read_cmd_t                                                       rd_cmd;
  logic                                                                rd_done;
  logic                                                                rd_error;
  logic                                                                wr_cmd_valid;
  logic                                                                wr_cmd_ready;
  dma_write_cmd_t                                                      wr_cmd;
  logic                                                                wr_done;
  logic                                                                wr_error;

  // ---------------------------------------------------------------------------
  // UNIT COMMANDS
  // ---------------------------------------------------------------------------
  logic                                                                key_cmd_valid;
  logic                                                                key_cmd_ready;
  key_cmd_t                                                            key_cmd;
  logic                                                                key_done;
  slot_info_t               [ KEY_SLOTS-1:0]                           slot_info;
  logic                     [  DIGEST_W-1:0]                           seed_pk;
  logic                     [     PATHS-1:0]                           shake_cmd_valid;
  logic                     [     PATHS-1:0]                           shake_cmd_ready;
  shake_cmd_t               [     PATHS-1:0]                           shake_cmd;
  logic                     [     PATHS-1:0]                           shake_done;
  logic                     [     PATHS-1:0]                           tree_shake_cmd_valid;
  logic                     [     PATHS-1:0]                           tree_shake_cmd_ready;
  shake_cmd_t                                                          tree_shake_cmd;
  shake_cmd_t                                                          tree_shake_cmd_shadowed;
  logic                                                                shadow_all;
  logic                     [     PATHS-1:0]                           tree_shake_done;
  logic                     [     PATHS-1:0]                           sample_cmd_valid;
  logic                     [     PATHS-1:0]                           sample_cmd_ready;
  sample_cmd_t              [     PATHS-1:0]                           sample_cmd;
  logic                     [     PATHS-1:0]                           sample_done;
  logic                                                                arith_cmd_valid;
  logic                                                                arith_cmd_ready;
  arith_cmd_t                                                          arith_cmd;
  logic                                                                arith_done;
  logic                                                                mat_cmd_valid;
  logic                                                                mat_cmd_ready;
  mat_cmd_t                                                            mat_cmd;
  logic                                                                mat_done;
  logic                                                                mat_tag_hit;
  logic                                                                tree_cmd_valid;
  logic                                                                tree_cmd_ready;
  tree_cmd_t                                                           tree_cmd;
  logic                                                                tree_done;
  logic                                                                tree_equal;
  logic                                                                tree_equal_n;
  logic                                                                pack_cmd_valid;
  logic                                                                pack_cmd_ready;
  pack_cmd_t                                                           pack_cmd;
  logic                                                                pack_done;
  logic                                                                pack_invalid;
  logic                                                                pack_invalid_n;
  logic                                                                rng_req_valid;
  logic                                                                rng_req_ready;
  rng_req_t                                                            rng_req;
  logic                                                                load_valid;
  logic                                                                load_ready;
  logic                     [     SET_W-1:0]                           load_set;
  set_desc_t                                                           load_desc;
  logic                                                                load_done;
  logic                                                                load_ok;

  // ---------------------------------------------------------------------------
  // DATA STREAMS
  // ---------------------------------------------------------------------------
  logic                                                                rd_shake_valid;
  logic                                                                rd_shake_ready;
  bs_beat_t                                                            rd_shake;
  logic                                                                rd_pack_valid;
  logic                                                                rd_pack_ready;
  bs_beat_t                                                            rd_pack;
  logic                     [     PATHS-1:0]                           pack_shake_valid;
  logic                     [     PATHS-1:0]                           pack_shake_ready;
  bs_beat_t                                                            pack_shake;
  logic                                                                pack_dma_valid;
  logic                                                                pack_dma_ready;
  bs_beat_t                                                            pack_dma;
  logic                                                                tree_abs_valid;
  logic                                                                tree_abs_ready;
  bs_beat_t                                                            tree_abs;
  logic                     [     PATHS-1:0]                           tree_ff_valid;
  logic                     [     PATHS-1:0]                           tree_ff_ready;
  ff_beat_t                 [     PATHS-1:0]                           tree_ff;
  logic                                                                tree_out_valid;
  logic                                                                tree_out_ready;
  bs_beat_t                                                            tree_out;
  logic                                                                key_secret_valid;
  logic                                                                key_secret_ready;
  bs_beat_t                                                            key_secret;
  logic                                                                key_public_valid;
  logic                                                                key_public_ready;
  bs_beat_t                                                            key_public;
  logic                     [     PATHS-1:0]                           fifo_p_valid;
  logic                     [     PATHS-1:0]                           fifo_p_ready;
  bs_beat_t                 [     PATHS-1:0]                           fifo_p;
  logic                     [     PATHS-1:0]                           fifo_z_valid;
  logic                     [     PATHS-1:0]                           fifo_z_ready;
  bs_beat_t                 [     PATHS-1:0]                           fifo_z;
  logic                     [     PATHS-1:0]                           fifo_c_valid;
  logic                     [     PATHS-1:0]                           fifo_c_ready;
  bs_beat_t                 [     PATHS-1:0]                           fifo_c;
  logic                     [     PATHS-1:0]                           tree_sqz_valid;
  logic                     [     PATHS-1:0]                           tree_sqz_ready;
  bs_beat_t                 [     PATHS-1:0]                           tree_sqz;
  logic                                                                keys_sqz_valid;
  logic                                                                keys_sqz_ready;
  bs_beat_t                                                            keys_sqz;
  logic                     [     PATHS-1:0]                           fp_arith_valid;
  logic                     [     PATHS-1:0]                           fp_arith_ready;
  es_beat_t                 [     PATHS-1:0]                           fp_arith;
  logic                                                                fp_mat_valid;
  logic                                                                fp_mat_ready;
  es_beat_t                                                            fp_mat;
  logic                     [     PATHS-1:0]                           fz_arith_valid;
  logic                     [     PATHS-1:0]                           fz_arith_ready;
  es_beat_t                 [     PATHS-1:0]                           fz_arith;
  logic                                                                fz_mat_valid;
  logic                                                                fz_mat_ready;
  es_beat_t                                                            fz_mat;
  logic                                                                parse_tree_valid;
  logic                                                                parse_tree_ready;
  bs_beat_t                                                            parse_tree;
  logic                                                                parse_keys_valid;
  logic                                                                parse_keys_ready;
  bs_beat_t                                                            parse_keys;
  logic                                                                parse_keys_elem_valid;
  logic                                                                parse_keys_elem_ready;
  es_beat_t                                                            parse_keys_elem;
  logic                                                                parse_arith_valid;
  logic                                                                parse_arith_ready;
  es_beat_t                                                            parse_arith;
  logic                                                                parse_mat_valid;
  logic                                                                parse_mat_ready;
  es_beat_t                                                            parse_mat;
  logic                                                                arith_s_valid;
  logic                                                                arith_s_ready;
  es_beat_t                                                            arith_s;
  logic                                                                arith_y_valid;
  logic                                                                arith_y_ready;
  es_beat_t                                                            arith_y;
  logic                                                                keys_s_valid;
  logic                                                                keys_s_ready;
  es_beat_t                                                            keys_s;
  logic                                                                keys_pk_valid;
  logic                                                                keys_pk_ready;
  bs_beat_t                                                            keys_pk;
  logic                                                                keys_pk_s_valid;
  logic                                                                keys_pk_s_ready;
  es_beat_t                                                            keys_pk_s;
  logic                                                                presign_valid;
  logic                     [    SLOT_W-1:0]                           presign_slot;
  logic                     [     SET_W-1:0]                           presign_set;
  logic                                                                rng_keys_valid;
  logic                                                                rng_keys_ready;
  bs_beat_t                                                            rng_keys;
  logic                                                                rng_tree_valid;
  logic                                                                rng_tree_ready;
  bs_beat_t                                                            rng_tree;
  logic                                                                row_req;
  logic                     [           1:0][                     8:0] row_addr;
  logic                                                                row_s;
  logic                                                                row_valid;
  elem_t                    [           1:0][LANES*COLS_PER_GROUP-1:0] row;
  elem_t                    [     MAX_N-1:0]                           mat_v;
  logic                                                                mat_v_loaded;
  logic                                                                e_we;
  cel_arith_pkg::e_write_t                                             e_write;
  logic                                                                ep_start;
  cel_arith_pkg::ep_start_t                                            ep_start_cfg;
  logic                                                                ep_wr_valid;
  es_beat_t                                                            ep_wr;
  logic                                                                ep_rd_valid;
  logic                                                                ep_rd_ready;
  es_beat_t                                                            ep_rd;
  elem_t                    [   2*PATHS-1:0][               MAX_N-1:0] v_buf;
  logic                     [       N_W-1:0]                           v_written;
  logic                                                                v_show;
  logic                     [    VBUF_W-1:0]                           v_show_buffer;
  logic                                                                s_keygen;
  logic                                                                drop_syndrome;
  logic                                                                dma_bus_wait;
  logic                                                                rng_wait;
  logic                                                                arith_s_any_valid;
  logic                                                                arith_s_any_ready;
  logic                                                                keys_s_in_ready;
  logic                     [  DIGEST_W-1:0]                           salt_verify;
  logic                     [  DIGEST_W-1:0]                           salt_sign;

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------
  logic                     [     PATHS-1:0]                           shake_busy;
  logic                     [     PATHS-1:0]                           shake_fault;
  logic                     [     PATHS-1:0]                           shake_parity_fault;
  logic                     [     PATHS-1:0]                           sample_fault;
  logic                     [     PATHS-1:0]                           sample_parity_fault;
  logic                                                                arith_fault;
  logic                                                                mat_fault;
  logic                                                                tree_fault;
  logic                                                                keys_fault;
  logic                                                                jobq_fault;
  logic                                                                arith_sweep_done;
  logic                                                                mat_sweep_done;
  logic                                                                tree_sweep_done;
  logic                                                                keys_sweep_done;
  logic                                                                arith_sec;
  logic                                                                mat_sec;
  logic                                                                tree_sec;
  logic                                                                tree_ded;
  logic                                                                keys_sec;
  logic                                                                dma_sec;
  logic                                                                dma_fault;
  logic                                                                dma_w_error;
  logic                                                                cpl_w_idle;
  logic                                                                sweep_done;
  // Core 1's busy flag for the testbench, which is its only reader.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                                shake1_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // no descriptor is fetched before every memory has been swept
  assign sweep_done = arith_sweep_done & mat_sweep_done & tree_sweep_done & keys_sweep_done;

  always_comb begin
    unit_fault = '0;
    unit_fault.keccak_mismatch = |shake_fault;
    unit_fault.budget = |sample_fault;
    unit_fault.sram_ded = arith_fault | mat_fault | keys_fault | dma_fault | tree_ded;
    unit_fault.parity = jobq_fault | rng_fault;  // queue and entropy; the others come as repairs
  end

  // a request or a unit waiting for random bytes
  assign rng_wait = (rng_req_valid & ~rng_req_ready) | (rng_tree_ready & ~rng_tree_valid) |
      (rng_keys_ready & ~rng_keys_valid);

  // KeyGen's syndrome goes to the key slot, every other s output to the
  // packer. Sign recomputes e the same way and drops the syndrome.
  assign arith_s_valid = arith_s_any_valid & ~s_keygen;
  assign arith_s_any_ready = s_keygen ? (drop_syndrome | keys_s_in_ready) : arith_s_ready;

  // ---------------------------------------------------------------------------
  // UNITS
  // ---------------------------------------------------------------------------
  cel_csr #(
      .LANES        (LANES),
      .KECCAK_ROUNDS(KECCAK_ROUNDS),
      .KEY_SLOTS    (KEY_SLOTS),
      .DESC_PREFETCH(DESC_PREFETCH),
      .PATHS        (PATHS)
  ) u_csr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .pready_o(pready_o),
      .prdata_o(prdata_o),
      .pslverr_o(pslverr_o),
      .entropy_valid_i(entropy_valid_i),
      .entropy_ready_o(entropy_ready_o),
      .entropy_data_i(entropy_data_i),
      .lc_state_i(lc_state_i),
      .irq_o(irq_o),
      .alarm_o(alarm_o),
      .job_set_i(job_set),
      .job_active_i(job_active),
      .cfg_o(cfg),
      .set_loaded_o(set_loaded),
      .load_valid_o(load_valid),
      .load_ready_i(load_ready),
      .load_set_o(load_set),
      .load_desc_o(load_desc),
      .load_done_i(load_done),
      .load_ok_i(load_ok),
      .rng_req_valid_i(rng_req_valid),
      .rng_req_ready_o(rng_req_ready),
      .rng_req_i(rng_req),
      .rng_keys_valid_o(rng_keys_valid),
      .rng_keys_ready_i(rng_keys_ready),
      .rng_keys_o(rng_keys),
      .rng_tree_valid_o(rng_tree_valid),
      .rng_tree_ready_i(rng_tree_ready),
      .rng_tree_o(rng_tree),
      .ring_enable_o(ring_enable),
      .ring_reset_o(ring_reset),
      .ring_base_o(ring_base),
      .ring_size_o(ring_size),
      .ring_prod_o(ring_prod),
      .cpl_base_o(cpl_base),
      .cpl_cons_o(cpl_cons),
      .abort_valid_o(abort_valid),
      .abort_idx_o(abort_idx),
      .coal_count_o(coal_count),
      .coal_timer_o(coal_timer),
      .ring_cons_i(ring_cons),
      .cpl_prod_i(cpl_prod),
      .cpl_irq_i(cpl_irq),
      .error_irq_i(error_irq),
      .ring_stopped_i(ring_stopped),
      .bus_stall_i(bus_stall),
      .abandoned_i(abandoned),
      .bus_bound_o(bus_bound),
      .rng_starved_o(rng_starved),
      .rng_fault_o(rng_fault),
      .engine_idle_i(seq_idle & dma_idle & jobq_idle),
      .sweep_done_i(sweep_done),
      .fault_i(seq_fault),
      .fault_valid_i(seq_fault_valid),
      .shake_busy_i(shake_busy[0]),
      .sec_i({seq_corrected, jobq_corrected, dma_sec, keys_sec, tree_sec, mat_sec, arith_sec}),
      .lc_change_o(lc_change),
      .slot_fault_i(seq_zeroize_outside),
      .zeroize_all_o(zeroize_all),
      .quiesce_o(quiesce),
      .test_mode_o(test_mode),
      .slot_info_i(slot_info),
      .presign_valid_i(presign_valid),
      .presign_slot_i(presign_slot),
      .presign_set_i(presign_set)
  );

  cel_jobq #(
      .DESC_PREFETCH(DESC_PREFETCH)
  ) u_jobq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (ring_enable & ~quiesce & sweep_done),
      .ring_reset_i    (ring_reset),
      .ring_base_i     (ring_base),
      .ring_size_i     (ring_size),
      .ring_prod_i     (ring_prod),
      .cpl_base_i      (cpl_base),
      .cpl_cons_i      (cpl_cons),
      .abort_valid_i   (abort_valid),
      .abort_idx_i     (abort_idx),
      .coal_count_i    (coal_count),
      .coal_timer_i    (coal_timer),
      .ring_cons_o     (ring_cons),
      .cpl_prod_o      (cpl_prod),
      .cpl_irq_o       (cpl_irq),
      .error_irq_o     (error_irq),
      .stopped_o       (ring_stopped),
      .idle_o          (jobq_idle),
      .desc_cmd_valid_o(desc_cmd_valid),
      .desc_cmd_ready_i(desc_cmd_ready),
      .desc_cmd_o      (desc_cmd),
      .desc_valid_i    (desc_valid),
      .desc_ready_o    (desc_ready),
      .desc_i          (desc_beat),
      .desc_done_i     (desc_done),
      .desc_error_i    (desc_error),
      .cpl_cmd_valid_o (cpl_cmd_valid),
      .cpl_cmd_ready_i (cpl_cmd_ready),
      .cpl_cmd_o       (cpl_cmd),
      .cpl_valid_o     (cpl_valid),
      .cpl_ready_i     (cpl_ready),
      .cpl_o           (cpl_beat),
      .cpl_done_i      (cpl_done),
      .cpl_error_i     (cpl_error),
      .cpl_w_idle_i    (cpl_w_idle),
      .w_error_i       (dma_w_error),
      .wr_idle_i       (wr_idle),
      .bus_error_i     (dma_bus_error),
      .bus_stall_i     (bus_stall),
      .job_bus_error_o (job_bus_error),
      .job_valid_o     (job_valid),
      .job_ready_i     (job_ready),
      .job_o           (job),
      .abort_o         (job_abort),
      .result_valid_i  (result_valid),
      .result_ready_o  (result_ready),
      .result_i        (result),
      .fault_o         (jobq_fault),
      .corrected_o     (jobq_corrected),
      .record_fault_o  (jobq_record_fault)
  );

  cel_dma u_dma (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .abort_i         (unit_abort),
      .bus_bound_i     (bus_bound),
      .desc_cmd_valid_i(desc_cmd_valid),
      .desc_cmd_ready_o(desc_cmd_ready),
      .desc_cmd_i      (desc_cmd),
      .desc_valid_o    (desc_valid),
      .desc_ready_i    (desc_ready),
      .desc_o          (desc_beat),
      .desc_done_o     (desc_done),
      .desc_error_o    (desc_error),
      .rd_cmd_valid_i  (rd_cmd_valid),
      .rd_cmd_ready_o  (rd_cmd_ready),
      .rd_cmd_i        (rd_cmd),
      .rd_shake_valid_o(rd_shake_valid),
      .rd_shake_ready_i(rd_shake_ready),
      .rd_shake_o      (rd_shake),
      .rd_pack_valid_o (rd_pack_valid),
      .rd_pack_ready_i (rd_pack_ready),
      .rd_pack_o       (rd_pack),
      .rd_done_o       (rd_done),
      .rd_error_o      (rd_error),
      .cpl_cmd_valid_i (cpl_cmd_valid),
      .cpl_cmd_ready_o (cpl_cmd_ready),
      .cpl_cmd_i       (cpl_cmd),
      .cpl_valid_i     (cpl_valid),
      .cpl_ready_o     (cpl_ready),
      .cpl_i           (cpl_beat),
      .cpl_done_o      (cpl_done),
      .cpl_error_o     (cpl_error),
      .cpl_w_idle_o    (cpl_w_idle),
      .wr_cmd_valid_i  (wr_cmd_valid),
      .wr_cmd_ready_o  (wr_cmd_ready),
      .wr_cmd_i        (wr_cmd),
      .wr_valid_i      (pack_dma_valid),
      .wr_ready_o      (pack_dma_ready),
      .wr_i            (pack_dma),
      .wr_done_o       (wr_done),
      .wr_error_o      (wr_error),
      .wr_idle_o       (wr_idle),
      .bus_error_o     (dma_bus_error),
      .stall_o         (bus_stall),
      .abandoned_o     (abandoned),
      .sec_o           (dma_sec),
      .fault_o         (dma_fault),
      .w_error_o       (dma_w_error),
      .idle_o          (dma_idle),
      .bus_wait_o      (dma_bus_wait),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arsize_o  (m_axi_arsize_o),
      .m_axi_arburst_o (m_axi_arburst_o),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .m_axi_rready_o  (m_axi_rready_o)
  );

  cel_seq #(
      .KEY_SLOTS(KEY_SLOTS),
      .PATHS    (PATHS)
  ) u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_valid_i       (job_valid),
      .job_ready_o       (job_ready),
      .job_i             (job),
      .abort_i           (job_abort),
      .job_bus_error_i   (job_bus_error),
      .result_valid_o    (result_valid),
      .result_ready_i    (result_ready),
      .result_o          (result),
      .job_set_o         (job_set),
      .job_active_o      (job_active),
      .cfg_i             (cfg),
      .set_loaded_i      (set_loaded),
      .lc_change_i       (lc_change),
      .test_mode_i       (test_mode),
      .rng_req_valid_o   (rng_req_valid),
      .rng_req_ready_i   (rng_req_ready),
      .rng_req_o         (rng_req),
      .rng_starved_i     (rng_starved),
      .bus_stall_i       (bus_stall),
      .unit_abort_o      (unit_abort),
      .key_cmd_valid_o   (key_cmd_valid),
      .key_cmd_ready_i   (key_cmd_ready),
      .key_cmd_o         (key_cmd),
      .key_done_i        (key_done),
      .slot_info_i       (slot_info),
      .seed_pk_i         (seed_pk),
      .shake_cmd_valid_o (shake_cmd_valid),
      .shake_cmd_ready_i (shake_cmd_ready),
      .shake_cmd_o       (shake_cmd),
      .shake_done_i      (shake_done),
      .shadow_all_o      (shadow_all),
      .sample_cmd_valid_o(sample_cmd_valid),
      .sample_cmd_ready_i(sample_cmd_ready),
      .sample_cmd_o      (sample_cmd),
      .sample_done_i     (sample_done),
      .chall2_i          (chall2),
      .arith_cmd_valid_o (arith_cmd_valid),
      .arith_cmd_ready_i (arith_cmd_ready),
      .arith_cmd_o       (arith_cmd),
      .arith_done_i      (arith_done),
      .mat_cmd_valid_o   (mat_cmd_valid),
      .mat_cmd_ready_i   (mat_cmd_ready),
      .mat_cmd_o         (mat_cmd),
      .mat_done_i        (mat_done),
      .mat_tag_hit_i     (mat_tag_hit),
      .tree_cmd_valid_o  (tree_cmd_valid),
      .tree_cmd_ready_i  (tree_cmd_ready),
      .tree_cmd_o        (tree_cmd),
      .tree_done_i       (tree_done),
      .tree_equal_i      (tree_equal),
      .tree_equal_n_i    (tree_equal_n),
      .pack_cmd_valid_o  (pack_cmd_valid),
      .pack_cmd_ready_i  (pack_cmd_ready),
      .pack_cmd_o        (pack_cmd),
      .pack_done_i       (pack_done),
      .pack_invalid_i    (pack_invalid),
      .pack_invalid_n_i  (pack_invalid_n),
      .rd_cmd_valid_o    (rd_cmd_valid),
      .rd_cmd_ready_i    (rd_cmd_ready),
      .rd_cmd_o          (rd_cmd),
      .rd_done_i         (rd_done),
      .rd_error_i        (rd_error),
      .wr_cmd_valid_o    (wr_cmd_valid),
      .wr_cmd_ready_i    (wr_cmd_ready),
      .wr_cmd_o          (wr_cmd),
      .wr_done_i         (wr_done),
      .wr_error_i        (wr_error),
      .wr_idle_i         (wr_idle),
      .dma_bus_wait_i    (dma_bus_wait),
      .rng_wait_i        (rng_wait),
      .unit_fault_i      (unit_fault),
      .unit_repair_i     (tree_fault | (|shake_parity_fault) | (|sample_parity_fault)),
      .key_fault_i       (keys_fault),
      .record_fault_i    (jobq_record_fault),
      .zeroize_outside_o (seq_zeroize_outside),
      .fault_valid_o     (seq_fault_valid),
      .corrected_o       (seq_corrected),
      .fault_o           (seq_fault),
      .idle_o            (seq_idle),
      .drop_syndrome_o   (drop_syndrome),
      .presign_valid_o   (presign_valid),
      .presign_slot_o    (presign_slot),
      .presign_set_o     (presign_set)
  );

  cel_keys #(
      .KEY_SLOTS(KEY_SLOTS)
  ) u_keys (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (unit_abort),
      .cfg_i            (cfg),
      .cmd_valid_i      (key_cmd_valid),
      .cmd_ready_o      (key_cmd_ready),
      .cmd_i            (key_cmd),
      .done_o           (key_done),
      // The sequencer also flags a fault raised while a decided result waits
      // for the job queue, when RUNNING still shows the job.
      .zeroize_all_i    (zeroize_all),
      .slot_info_o      (slot_info),
      .pack_valid_i     (parse_keys_valid),
      .pack_ready_o     (parse_keys_ready),
      .pack_i           (parse_keys),
      .pack_elem_valid_i(parse_keys_elem_valid),
      .pack_elem_ready_o(parse_keys_elem_ready),
      .pack_elem_i      (parse_keys_elem),
      .seed_valid_i     (rng_keys_valid),
      .seed_ready_o     (rng_keys_ready),
      .seed_i           (rng_keys),
      .sqz_valid_i      (keys_sqz_valid),
      .sqz_ready_o      (keys_sqz_ready),
      .sqz_i            (keys_sqz),
      .s_valid_i        (arith_s_any_valid & s_keygen & ~drop_syndrome),
      .s_ready_o        (keys_s_in_ready),
      .s_i              (arith_s),
      .secret_valid_o   (key_secret_valid),
      .secret_ready_i   (key_secret_ready),
      .secret_o         (key_secret),
      .public_valid_o   (key_public_valid),
      .public_ready_i   (key_public_ready),
      .public_o         (key_public),
      .s_valid_o        (keys_s_valid),
      .s_ready_i        (keys_s_ready),
      .s_o              (keys_s),
      .pk_valid_o       (keys_pk_valid),
      .pk_ready_i       (keys_pk_ready),
      .pk_o             (keys_pk),
      .pk_s_valid_o     (keys_pk_s_valid),
      .pk_s_ready_i     (keys_pk_s_ready),
      .pk_s_o           (keys_pk_s),
      .seed_pk_o        (seed_pk),
      .sweep_done_o     (keys_sweep_done),
      .fault_o          (keys_fault),
      .sec_o            (keys_sec)
  );

  cel_shake #(
      .KECCAK_ROUNDS(KECCAK_ROUNDS)
  ) u_shake (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .abort_i           (unit_abort),
      .seq_cmd_valid_i   (shake_cmd_valid[0]),
      .seq_cmd_ready_o   (shake_cmd_ready[0]),
      .seq_cmd_i         (shake_cmd[0]),
      .seq_done_o        (shake_done[0]),
      .tree_cmd_valid_i  (tree_shake_cmd_valid[0]),
      .tree_cmd_ready_o  (tree_shake_cmd_ready[0]),
      .tree_cmd_i        (tree_shake_cmd_shadowed),
      .tree_done_o       (tree_shake_done[0]),
      .dma_valid_i       (rd_shake_valid),
      .dma_ready_o       (rd_shake_ready),
      .dma_i             (rd_shake),
      .pack_valid_i      (pack_shake_valid[0]),
      .pack_ready_o      (pack_shake_ready[0]),
      .pack_i            (pack_shake),
      .tree_valid_i      (tree_abs_valid),
      .tree_ready_o      (tree_abs_ready),
      .tree_i            (tree_abs),
      .tree_ff_valid_i   (tree_ff_valid[0]),
      .tree_ff_ready_o   (tree_ff_ready[0]),
      .tree_ff_i         (tree_ff[0]),
      .key_secret_valid_i(key_secret_valid),
      .key_secret_ready_o(key_secret_ready),
      .key_secret_i      (key_secret),
      .key_public_valid_i(key_public_valid),
      .key_public_ready_o(key_public_ready),
      .key_public_i      (key_public),
      .fifo_p_valid_o    (fifo_p_valid[0]),
      .fifo_p_ready_i    (fifo_p_ready[0]),
      .fifo_p_o          (fifo_p[0]),
      .fifo_z_valid_o    (fifo_z_valid[0]),
      .fifo_z_ready_i    (fifo_z_ready[0]),
      .fifo_z_o          (fifo_z[0]),
      .fifo_c_valid_o    (fifo_c_valid[0]),
      .fifo_c_ready_i    (fifo_c_ready[0]),
      .fifo_c_o          (fifo_c[0]),
      .tree_sqz_valid_o  (tree_sqz_valid[0]),
      .tree_sqz_ready_i  (tree_sqz_ready[0]),
      .tree_sqz_o        (tree_sqz[0]),
      .keys_sqz_valid_o  (keys_sqz_valid),
      .keys_sqz_ready_i  (keys_sqz_ready),
      .keys_sqz_o        (keys_sqz),
      .busy_o            (shake_busy[0]),
      .fault_o           (shake_fault[0]),
      .parity_fault_o    (shake_parity_fault[0])
  );

  cel_sample u_sample (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .abort_i         (unit_abort),
      .cfg_i           (cfg),
      .cmd_valid_i     (sample_cmd_valid[0]),
      .cmd_ready_o     (sample_cmd_ready[0]),
      .cmd_i           (sample_cmd[0]),
      .done_o          (sample_done[0]),
      .fifo_p_valid_i  (fifo_p_valid[0]),
      .fifo_p_ready_o  (fifo_p_ready[0]),
      .fifo_p_i        (fifo_p[0]),
      .fifo_z_valid_i  (fifo_z_valid[0]),
      .fifo_z_ready_o  (fifo_z_ready[0]),
      .fifo_z_i        (fifo_z[0]),
      .fifo_c_valid_i  (fifo_c_valid[0]),
      .fifo_c_ready_o  (fifo_c_ready[0]),
      .fifo_c_i        (fifo_c[0]),
      .fp_arith_valid_o(fp_arith_valid[0]),
      .fp_arith_ready_i(fp_arith_ready[0]),
      .fp_arith_o      (fp_arith[0]),
      .fp_mat_valid_o  (fp_mat_valid),
      .fp_mat_ready_i  (fp_mat_ready),
      .fp_mat_o        (fp_mat),
      .fz_arith_valid_o(fz_arith_valid[0]),
      .fz_arith_ready_i(fz_arith_ready[0]),
      .fz_arith_o      (fz_arith[0]),
      .fz_mat_valid_o  (fz_mat_valid),
      .fz_mat_ready_i  (fz_mat_ready),
      .fz_mat_o        (fz_mat),
      .chall2_o        (chall2),
      .fault_o         (sample_fault[0]),
      .parity_fault_o  (sample_parity_fault[0])
  );

  cel_arith #(
      .LANES(LANES),
      .PATHS(PATHS)
  ) u_arith (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .abort_i        (unit_abort),
      .cfg_i          (cfg),
      .cmd_valid_i    (arith_cmd_valid),
      .cmd_ready_o    (arith_cmd_ready),
      .cmd_i          (arith_cmd),
      .done_o         (arith_done),
      .load_valid_i   (load_valid),
      .load_ready_o   (load_ready),
      .load_set_i     (load_set),
      .load_desc_i    (load_desc),
      .load_done_o    (load_done),
      .load_ok_o      (load_ok),
      .fp_valid_i     (fp_arith_valid),
      .fp_ready_o     (fp_arith_ready),
      .fp_i           (fp_arith),
      .fz_valid_i     (fz_arith_valid),
      .fz_ready_o     (fz_arith_ready),
      .fz_i           (fz_arith),
      .y_valid_i      (parse_arith_valid),
      .y_ready_o      (parse_arith_ready),
      .y_i            (parse_arith),
      .row_req_o      (row_req),
      .row_addr_o     (row_addr),
      .row_s_o        (row_s),
      .row_valid_i    (row_valid),
      .row_i          (row),
      .v_i            (mat_v),
      .v_loaded_i     (mat_v_loaded),
      .s_valid_o      (arith_s_any_valid),
      .s_ready_i      (arith_s_any_ready),
      .s_o            (arith_s),
      .y_valid_o      (arith_y_valid),
      .y_ready_i      (arith_y_ready),
      .y_o            (arith_y),
      .e_we_o         (e_we),
      .e_write_o      (e_write),
      .ep_start_o     (ep_start),
      .ep_start_cfg_o (ep_start_cfg),
      .ep_wr_valid_o  (ep_wr_valid),
      .ep_wr_o        (ep_wr),
      .ep_rd_valid_i  (ep_rd_valid),
      .ep_rd_ready_o  (ep_rd_ready),
      .ep_rd_i        (ep_rd),
      .v_buf_i        (v_buf),
      .v_written_i    (v_written),
      .v_show_o       (v_show),
      .v_show_buffer_o(v_show_buffer),
      .s_keygen_o     (s_keygen),
      .sweep_done_o   (arith_sweep_done),
      .fault_o        (arith_fault),
      .sec_o          (arith_sec)
  );

  cel_mat #(
      .LANES(LANES),
      .PATHS(PATHS)
  ) u_mat (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .abort_i        (unit_abort),
      .cfg_i          (cfg),
      .cfg_set_i      (job_set),
      .cmd_valid_i    (mat_cmd_valid),
      .cmd_ready_o    (mat_cmd_ready),
      .cmd_i          (mat_cmd),
      .done_o         (mat_done),
      .tag_hit_o      (mat_tag_hit),
      .fp_valid_i     (fp_mat_valid),
      .fp_ready_o     (fp_mat_ready),
      .fp_i           (fp_mat),
      .fz_valid_i     (fz_mat_valid),
      .fz_ready_o     (fz_mat_ready),
      .fz_i           (fz_mat),
      .s_valid_i      (keys_s_valid),
      .s_ready_o      (keys_s_ready),
      .s_i            (keys_s),
      .v_valid_i      (parse_mat_valid),
      .v_ready_o      (parse_mat_ready),
      .v_i            (parse_mat),
      .row_req_i      (row_req),
      .row_addr_i     (row_addr),
      .row_s_i        (row_s),
      .row_valid_o    (row_valid),
      .row_o          (row),
      .v_o            (mat_v),
      .v_loaded_o     (mat_v_loaded),
      .e_we_i         (e_we),
      .e_write_i      (e_write),
      .ep_start_i     (ep_start),
      .ep_start_cfg_i (ep_start_cfg),
      .ep_wr_valid_i  (ep_wr_valid),
      .ep_wr_i        (ep_wr),
      .ep_rd_valid_o  (ep_rd_valid),
      .ep_rd_ready_i  (ep_rd_ready),
      .ep_rd_o        (ep_rd),
      .v_written_o    (v_written),
      .v_show_i       (v_show),
      .v_show_buffer_i(v_show_buffer),
      .v_buf_o        (v_buf),
      .sweep_done_o   (mat_sweep_done),
      .fault_o        (mat_fault),
      .sec_o          (mat_sec)
  );

  cel_tree #(
      .PATHS(PATHS)
  ) u_tree (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (unit_abort),
      .cfg_i            (cfg),
      .cmd_valid_i      (tree_cmd_valid),
      .cmd_ready_o      (tree_cmd_ready),
      .cmd_i            (tree_cmd),
      .done_o           (tree_done),
      .equal_o          (tree_equal),
      .equal_n_o        (tree_equal_n),
      .shake_cmd_valid_o(tree_shake_cmd_valid),
      .shake_cmd_ready_i(tree_shake_cmd_ready),
      .shake_cmd_o      (tree_shake_cmd),
      .shake_done_i     (tree_shake_done),
      .pack_valid_i     (parse_tree_valid),
      .pack_ready_o     (parse_tree_ready),
      .pack_i           (parse_tree),
      .rng_valid_i      (rng_tree_valid),
      .rng_ready_o      (rng_tree_ready),
      .rng_i            (rng_tree),
      .sqz_valid_i      (tree_sqz_valid),
      .sqz_ready_o      (tree_sqz_ready),
      .sqz_i            (tree_sqz),
      .abs_valid_o      (tree_abs_valid),
      .abs_ready_i      (tree_abs_ready),
      .abs_o            (tree_abs),
      .ff_valid_o       (tree_ff_valid),
      .ff_ready_i       (tree_ff_ready),
      .ff_o             (tree_ff),
      .out_valid_o      (tree_out_valid),
      .out_ready_i      (tree_out_ready),
      .out_o            (tree_out),
      .chall2_i         (chall2),
      .salt_verify_o    (salt_verify),
      .salt_sign_o      (salt_sign),
      .sweep_done_o     (tree_sweep_done),
      .fault_o          (tree_fault),
      .ded_o            (tree_ded),
      .sec_o            (tree_sec)
  );

  // the verify-side sponges of verify-after-sign are part of the Sign job
  always_comb begin
    tree_shake_cmd_shadowed = tree_shake_cmd;
    tree_shake_cmd_shadowed.secret = tree_shake_cmd.secret || shadow_all;
  end

  cel_pack #(
      .PATHS(PATHS)
  ) u_pack (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .abort_i          (unit_abort),
      .cfg_i            (cfg),
      .cmd_valid_i      (pack_cmd_valid),
      .cmd_ready_o      (pack_cmd_ready),
      .cmd_i            (pack_cmd),
      .done_o           (pack_done),
      .invalid_o        (pack_invalid),
      .invalid_n_o      (pack_invalid_n),
      .in_valid_i       (rd_pack_valid),
      .in_ready_o       (rd_pack_ready),
      .in_i             (rd_pack),
      .tree_valid_o     (parse_tree_valid),
      .tree_ready_i     (parse_tree_ready),
      .tree_o           (parse_tree),
      .keys_valid_o     (parse_keys_valid),
      .keys_ready_i     (parse_keys_ready),
      .keys_o           (parse_keys),
      .keys_elem_valid_o(parse_keys_elem_valid),
      .keys_elem_ready_i(parse_keys_elem_ready),
      .keys_elem_o      (parse_keys_elem),
      .arith_valid_o    (parse_arith_valid),
      .arith_ready_i    (parse_arith_ready),
      .arith_o          (parse_arith),
      .mat_valid_o      (parse_mat_valid),
      .mat_ready_i      (parse_mat_ready),
      .mat_o            (parse_mat),
      .arith_s_valid_i  (arith_s_valid),
      .arith_s_ready_o  (arith_s_ready),
      .arith_s_i        (arith_s),
      .arith_y_valid_i  (arith_y_valid),
      .arith_y_ready_o  (arith_y_ready),
      .arith_y_i        (arith_y),
      .mat_v_i          (mat_v),
      .salt_verify_i    (salt_verify),
      .salt_sign_i      (salt_sign),
      .tree_in_valid_i  (tree_out_valid),
      .tree_in_ready_o  (tree_out_ready),
      .tree_in_i        (tree_out),
      .key_pk_valid_i   (keys_pk_valid),
      .key_pk_ready_o   (keys_pk_ready),
      .key_pk_i         (keys_pk),
      .key_s_valid_i    (keys_pk_s_valid),
      .key_s_ready_o    (keys_pk_s_ready),
      .key_s_i          (keys_pk_s),
      .shake_valid_o    (pack_shake_valid),
      .shake_ready_i    (pack_shake_ready),
      .shake_o          (pack_shake),
      .dma_valid_o      (pack_dma_valid),
      .dma_ready_i      (pack_dma_ready),
      .dma_o            (pack_dma)
  );

  // ---------------------------------------------------------------------------
  // SECOND CROSS-ID PATH
  // ---------------------------------------------------------------------------
  if (PATHS > 1) begin : g_path1
    logic spare_dma_ready;
    logic spare_tree_ready;
    logic spare_key_secret_ready;
    logic spare_key_public_ready;
    logic spare_keys_sqz_valid;
    bs_beat_t spare_keys_sqz;
    logic spare_fp_mat_valid;
    es_beat_t spare_fp_mat;
    logic spare_fz_mat_valid;
    es_beat_t spare_fz_mat;
    logic [MAX_T-1:0] spare_chall2;
    logic unused_path1;

    // Core 1 absorbs only from its sequencer and tree commands, the tree's fast-forward input
    // and the packer. seed_sk, the DMA and the tree's byte stream reach core 0 alone.
    cel_shake #(
        .KECCAK_ROUNDS(KECCAK_ROUNDS)
    ) u_shake1 (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .abort_i           (unit_abort),
        .seq_cmd_valid_i   (shake_cmd_valid[1]),
        .seq_cmd_ready_o   (shake_cmd_ready[1]),
        .seq_cmd_i         (shake_cmd[1]),
        .seq_done_o        (shake_done[1]),
        .tree_cmd_valid_i  (tree_shake_cmd_valid[1]),
        .tree_cmd_ready_o  (tree_shake_cmd_ready[1]),
        .tree_cmd_i        (tree_shake_cmd_shadowed),
        .tree_done_o       (tree_shake_done[1]),
        .dma_valid_i       (1'b0),
        .dma_ready_o       (spare_dma_ready),
        .dma_i             ('0),
        .pack_valid_i      (pack_shake_valid[1]),
        .pack_ready_o      (pack_shake_ready[1]),
        .pack_i            (pack_shake),
        .tree_valid_i      (1'b0),
        .tree_ready_o      (spare_tree_ready),
        .tree_i            ('0),
        .tree_ff_valid_i   (tree_ff_valid[1]),
        .tree_ff_ready_o   (tree_ff_ready[1]),
        .tree_ff_i         (tree_ff[1]),
        .key_secret_valid_i(1'b0),
        .key_secret_ready_o(spare_key_secret_ready),
        .key_secret_i      ('0),
        .key_public_valid_i(1'b0),
        .key_public_ready_o(spare_key_public_ready),
        .key_public_i      ('0),
        .fifo_p_valid_o    (fifo_p_valid[1]),
        .fifo_p_ready_i    (fifo_p_ready[1]),
        .fifo_p_o          (fifo_p[1]),
        .fifo_z_valid_o    (fifo_z_valid[1]),
        .fifo_z_ready_i    (fifo_z_ready[1]),
        .fifo_z_o          (fifo_z[1]),
        .fifo_c_valid_o    (fifo_c_valid[1]),
        .fifo_c_ready_i    (fifo_c_ready[1]),
        .fifo_c_o          (fifo_c[1]),
        .tree_sqz_valid_o  (tree_sqz_valid[1]),
        .tree_sqz_ready_i  (tree_sqz_ready[1]),
        .tree_sqz_o        (tree_sqz[1]),
        .keys_sqz_valid_o  (spare_keys_sqz_valid),
        .keys_sqz_ready_i  (1'b0),
        .keys_sqz_o        (spare_keys_sqz),
        .busy_o            (shake_busy[1]),
        .fault_o           (shake_fault[1]),
        .parity_fault_o    (shake_parity_fault[1])
    );

    // Sampler 1 feeds cel_arith alone. Its matrix outputs are never ready, so a path-1
    // command that named the matrix bank would stall into the sequencer's watchdog.
    cel_sample u_sample1 (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .abort_i         (unit_abort),
        .cfg_i           (cfg),
        .cmd_valid_i     (sample_cmd_valid[1]),
        .cmd_ready_o     (sample_cmd_ready[1]),
        .cmd_i           (sample_cmd[1]),
        .done_o          (sample_done[1]),
        .fifo_p_valid_i  (fifo_p_valid[1]),
        .fifo_p_ready_o  (fifo_p_ready[1]),
        .fifo_p_i        (fifo_p[1]),
        .fifo_z_valid_i  (fifo_z_valid[1]),
        .fifo_z_ready_o  (fifo_z_ready[1]),
        .fifo_z_i        (fifo_z[1]),
        .fifo_c_valid_i  (fifo_c_valid[1]),
        .fifo_c_ready_o  (fifo_c_ready[1]),
        .fifo_c_i        (fifo_c[1]),
        .fp_arith_valid_o(fp_arith_valid[1]),
        .fp_arith_ready_i(fp_arith_ready[1]),
        .fp_arith_o      (fp_arith[1]),
        .fp_mat_valid_o  (spare_fp_mat_valid),
        .fp_mat_ready_i  (1'b0),
        .fp_mat_o        (spare_fp_mat),
        .fz_arith_valid_o(fz_arith_valid[1]),
        .fz_arith_ready_i(fz_arith_ready[1]),
        .fz_arith_o      (fz_arith[1]),
        .fz_mat_valid_o  (spare_fz_mat_valid),
        .fz_mat_ready_i  (1'b0),
        .fz_mat_o        (spare_fz_mat),
        .chall2_o        (spare_chall2),
        .fault_o         (sample_fault[1]),
        .parity_fault_o  (sample_parity_fault[1])
    );

    assign shake1_busy = shake_busy[1];

    assign unused_path1 = ^{
        spare_dma_ready,
        spare_tree_ready,
        spare_key_secret_ready,
        spare_key_public_ready,
        spare_keys_sqz_valid,
        spare_keys_sqz,
        spare_fp_mat_valid,
        spare_fp_mat,
        spare_fz_mat_valid,
        spare_fz_mat,
        spare_chall2
    };

    `CEL_ASSERT(Path1NoKeySqueeze, !spare_keys_sqz_valid)
    `CEL_ASSERT(Path1NoMatrixElements, !spare_fp_mat_valid && !spare_fz_mat_valid)

    // HAND-OVER ORDER
    // The tree never offers its own sponge command to a core that waits for the tree's byte
    // stream or fast-forward beat. That wait belongs to a sequencer command taken ahead of a
    // tree command which hashes on the same core, and the two would wait for each other.
    `CEL_ASSERT_DIS(TreeSpongeToWaitingCore,
                    !(tree_shake_cmd_valid[0] && tree_abs_ready) &&
                    ((tree_shake_cmd_valid & tree_ff_ready) == '0),
                    unit_abort)
  end else begin : g_one_path
    assign shake1_busy = 1'b0;
  end

endmodule
