# Verify after sign with the signature written over its own message, with
# separate buffers, with a message that the host changes once the SIGN has
# read it, and with a parked presign, on an RSDP fast-tree set and on both
# tree shapes of RSDP(G)
VAS_BUFFER_SETS  := small_r_f192 small_g_t192 tiny_g_f128
VAS_BUFFER_TESTS := $(foreach s,$(VAS_BUFFER_SETS),top_vas_overlap_$(s) top_vas_separate_$(s) top_vas_changed_$(s)) \
                    top_vas_presign_overlap_small_r_f192
TOP_TESTS += $(VAS_BUFFER_TESTS)
