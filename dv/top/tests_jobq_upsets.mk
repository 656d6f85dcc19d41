# Upsets of the job queue's coded state, counters, flags, address steps and
# prefetched descriptors, on the fault build
JOBQ_UPSET_TESTS := fault_jobq_state_keygen fault_jobq_send_keygen fault_jobq_flags_keygen \
                    fault_jobq_cpl_count_keygen fault_jobq_fetch_count_keygen fault_jobq_ring_base_keygen \
                    fault_jobq_sum_wait_keygen fault_jobq_sum_copy_keygen fault_jobq_cpl_addr_keygen \
                    fault_jobq_job_parity_keygen fault_jobq_job_parity_offered_keygen \
                    fault_jobq_desc_pk_addr_keygen fault_jobq_desc_pk_addr_high_keygen \
                    fault_jobq_desc_read_addr_keygen
FAULT_TESTS += $(JOBQ_UPSET_TESTS)
