TOP_TESTS += top_presign top_presign_binding top_r9_presign_consumed top_r16_presign_discard \
             top_key_policy top_check_order top_build_smoke top_lifecycle_slots top_seed_latch
