TOP_TESTS += top_secret_scan
