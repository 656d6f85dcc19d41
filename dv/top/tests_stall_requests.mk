# A request held on AR or AW while the bus stalls, and a stray R beat behind
# an RLAST on a burst's first beat
STALL_REQUEST_TESTS := top_stall_held_ar top_stall_held_aw top_stray_rlast_first_beat
TOP_TESTS += $(STALL_REQUEST_TESTS)
