TOP_TESTS += top_secret_scan top_sign_tiny_r_t128 top_sign_tiny_g_f128 top_sign_small_r_f192 top_sign_small_g_t192 \
             top_sign_small_r_t256 top_sign_small_g_f256 top_r3_sign_large_r top_sign_large_g top_sign_sequence \
             top_sign_policy top_sign_chall2_ends top_sign_budget top_sign_slverr \
             top_sign_abort top_r6_path_last top_r4_shake_busy_large_r top_r5_shake_busy_large_g
