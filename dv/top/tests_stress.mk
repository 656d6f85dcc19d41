# W backpressure, random bus timing, write errors and aborts with writes in
# flight, and stray responses while an address waits
TOP_TESTS += top_stress_w_backpressure top_stress_bus_a top_stress_bus_b top_stress_bus_c \
             top_stress_write_errors top_stress_abort_record_wait top_stress_abort_sweep \
             top_stress_reset_w_stopped top_stress_stray_record_wait \
             top_stress_stray_r_waiting top_stress_stray_b_waiting
