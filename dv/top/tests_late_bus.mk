# Stray responses after a job's program has ended or while it runs with no
# data transfer, inside the job's bus error window and one cycle after it, on
# the fault build
LATE_BUS_TESTS := fault_late_bus_keygen_b fault_late_bus_keygen_r fault_late_bus_import_b \
                  fault_late_bus_import_r fault_late_bus_other fault_late_bus_scrub \
                  fault_late_bus_lifecycle fault_late_bus_keygen_after fault_late_bus_import_after
FAULT_TESTS += $(LATE_BUS_TESTS)
