+incdir+${CEL_ROOT}/rtl
${CEL_ROOT}/rtl/cel_pkg.sv
${CEL_ROOT}/rtl/prim/cel_secded_pkg.sv
${CEL_ROOT}/rtl/prim/cel_fifo.sv
${CEL_ROOT}/rtl/prim/cel_skid.sv
${CEL_ROOT}/rtl/prim/cel_secded_enc.sv
${CEL_ROOT}/rtl/prim/cel_secded_dec.sv
${CEL_ROOT}/rtl/prim/cel_d3_check.sv
${CEL_ROOT}/rtl/prim/cel_par_check.sv
${CEL_ROOT}/rtl/prim/cel_cpl_check.sv
${CEL_ROOT}/rtl/prim/cel_sram_1p_tile.sv
${CEL_ROOT}/rtl/prim/cel_sram_2p_tile.sv
${CEL_ROOT}/rtl/prim/cel_ram_1p.sv
${CEL_ROOT}/rtl/prim/cel_ram_2p.sv
${CEL_ROOT}/rtl/cel_shake_pkg.sv
${CEL_ROOT}/rtl/cel_shake_round.sv
${CEL_ROOT}/rtl/cel_shake_core.sv
${CEL_ROOT}/rtl/cel_shake_absorb.sv
${CEL_ROOT}/rtl/cel_shake_squeeze.sv
${CEL_ROOT}/rtl/cel_shake_ctx.sv
${CEL_ROOT}/rtl/cel_shake_ctrl.sv
${CEL_ROOT}/rtl/cel_shake.sv
${CEL_ROOT}/rtl/cel_sample_queue.sv
${CEL_ROOT}/rtl/cel_sample_fifo.sv
${CEL_ROOT}/rtl/cel_sample_reject.sv
${CEL_ROOT}/rtl/cel_sample_chall2.sv
${CEL_ROOT}/rtl/cel_sample.sv
${CEL_ROOT}/rtl/cel_arith_pkg.sv
${CEL_ROOT}/rtl/cel_arith_barrett.sv
${CEL_ROOT}/rtl/cel_arith_elem_in.sv
${CEL_ROOT}/rtl/cel_arith_load.sv
${CEL_ROOT}/rtl/cel_arith_elem.sv
${CEL_ROOT}/rtl/cel_arith_lane.sv
${CEL_ROOT}/rtl/cel_arith_pass.sv
${CEL_ROOT}/rtl/cel_arith_mac.sv
${CEL_ROOT}/rtl/cel_arith_tables.sv
${CEL_ROOT}/rtl/cel_arith_chall1.sv
${CEL_ROOT}/rtl/cel_arith_front.sv
${CEL_ROOT}/rtl/cel_arith_slots.sv
${CEL_ROOT}/rtl/cel_arith.sv
${CEL_ROOT}/rtl/cel_mat_estore.sv
${CEL_ROOT}/rtl/cel_mat_rowwr.sv
${CEL_ROOT}/rtl/cel_mat.sv
${CEL_ROOT}/rtl/cel_tree_pkg.sv
${CEL_ROOT}/rtl/cel_tree_stack.sv
${CEL_ROOT}/rtl/cel_tree_groups.sv
${CEL_ROOT}/rtl/cel_tree_ref.sv
${CEL_ROOT}/rtl/cel_tree_verify_data.sv
${CEL_ROOT}/rtl/cel_tree_verify.sv
${CEL_ROOT}/rtl/cel_tree_mem.sv
${CEL_ROOT}/rtl/cel_tree_port.sv
${CEL_ROOT}/rtl/cel_tree_build.sv
${CEL_ROOT}/rtl/cel_tree_sign.sv
${CEL_ROOT}/rtl/cel_tree_sqz_hold.sv
${CEL_ROOT}/rtl/cel_tree_ff_hold.sv
${CEL_ROOT}/rtl/cel_tree_cores.sv
${CEL_ROOT}/rtl/cel_tree_cmt1.sv
${CEL_ROOT}/rtl/cel_tree.sv
${CEL_ROOT}/rtl/cel_pack_parse.sv
${CEL_ROOT}/rtl/cel_pack_emit.sv
${CEL_ROOT}/rtl/cel_pack.sv
${CEL_ROOT}/rtl/cel_keys_mem.sv
${CEL_ROOT}/rtl/cel_keys_gather.sv
${CEL_ROOT}/rtl/cel_keys.sv
${CEL_ROOT}/rtl/cel_dma_rd_buf.sv
${CEL_ROOT}/rtl/cel_dma_rd_client.sv
${CEL_ROOT}/rtl/cel_dma_rd_track.sv
${CEL_ROOT}/rtl/cel_dma_wr_client.sv
${CEL_ROOT}/rtl/cel_dma_wr_track.sv
${CEL_ROOT}/rtl/cel_dma_watch.sv
${CEL_ROOT}/rtl/cel_dma.sv
${CEL_ROOT}/rtl/cel_jobq_hold.sv
${CEL_ROOT}/rtl/cel_jobq_fetch.sv
${CEL_ROOT}/rtl/cel_jobq.sv
${CEL_ROOT}/rtl/cel_csr_pkg.sv
${CEL_ROOT}/rtl/cel_csr_derive.sv
${CEL_ROOT}/rtl/cel_csr_count.sv
${CEL_ROOT}/rtl/cel_csr_sets.sv
${CEL_ROOT}/rtl/cel_csr_entropy.sv
${CEL_ROOT}/rtl/cel_csr_bound.sv
${CEL_ROOT}/rtl/cel_csr.sv
${CEL_ROOT}/rtl/cel_seq_pkg.sv
${CEL_ROOT}/rtl/cel_seq_rom.sv
${CEL_ROOT}/rtl/cel_seq_pc.sv
${CEL_ROOT}/rtl/cel_seq_presign.sv
${CEL_ROOT}/rtl/cel_seq_result.sv
${CEL_ROOT}/rtl/cel_seq_cmd_reg.sv
${CEL_ROOT}/rtl/cel_seq_board.sv
${CEL_ROOT}/rtl/cel_seq_check.sv
${CEL_ROOT}/rtl/cel_seq_issue.sv
${CEL_ROOT}/rtl/cel_seq_admit.sv
${CEL_ROOT}/rtl/cel_seq_cond.sv
${CEL_ROOT}/rtl/cel_seq_const.sv
${CEL_ROOT}/rtl/cel_seq_cursor.sv
${CEL_ROOT}/rtl/cel_seq_fault.sv
${CEL_ROOT}/rtl/cel_seq_state.sv
${CEL_ROOT}/rtl/cel_seq_job.sv
${CEL_ROOT}/rtl/cel_seq_exec.sv
${CEL_ROOT}/rtl/cel_seq.sv
${CEL_ROOT}/rtl/cel_top.sv
