# A TRNG that stops, a subordinate that stops answering, the wait bounds'
# registers, the completion record's status complement, and stray responses
# around a completion record and an early RLAST
STALL_TESTS := top_stall_pause top_stall_trng_sign top_stall_read top_stall_write_b top_stall_write_w top_stall_bounds_regs \
               top_record_complement top_record_complement_rule top_stray_after_record top_stray_rlast_pad
TOP_TESTS += $(STALL_TESTS)
