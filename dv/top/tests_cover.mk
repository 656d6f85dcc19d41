TOP_TESTS += top_cover_sets top_cover_buffers top_cover_abort_phases top_cover_lifecycle_phases \
             top_cover_presign_rules top_cover_presign_bus_error
