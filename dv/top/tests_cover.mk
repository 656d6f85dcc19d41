TOP_TESTS += top_cover_sets top_cover_buffers
