TOP_TESTS += top_sign_reject
