# Upsets of the job queue's held completion and of the SHAKE output queue, and
# a bus error while a PRESIGN's completion waits, on the fault build
UPSET_TESTS := fault_jobq_held_status_sign fault_jobq_held_status_n_sign fault_jobq_held_out_bytes_sign fault_jobq_held_tag_sign \
               fault_jobq_held_index_sign fault_shake_level_lost_sign fault_shake_level_phantom_sign \
               fault_shake_queue_full_sign fault_presign_bus_error_wait fault_presign_bus_error_held
FAULT_TESTS += $(UPSET_TESTS)
