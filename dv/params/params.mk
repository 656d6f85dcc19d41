PARAM_BUILD := $(BUILD)/params

# the smoke test of the parameter builds, and two tests that ran there before it was written
PARAM_TESTS := $(filter top_build_smoke,$(TOP_TESTS)) top_keygen top_verify_tiny_r_t128

# the harness is told the sizes it cannot read from the design
param_value = $(or $(patsubst $(1)=%,%,$(filter $(1)=%,$(PARAM_$(2)))),$(shell sed -n \
  's/.*localparam int unsigned $(1)_DEFAULT = \([0-9]*\);.*/\1/p' $(CEL_ROOT)/rtl/cel_pkg.sv))
param_args = +key_slots=$(call param_value,KEY_SLOTS,$(1)) +lanes=$(call param_value,LANES,$(1))

# $(call param_rule,build): one harness build, made once while its tests wait
define param_rule
$(PARAM_BUILD)/$(1)/Vcel_top_tb: $(TOP_DEPS)
	@mkdir -p $$(@D)
	$(SIM_VERILATE) $(TOP_VFLAGS) $(addprefix -G,$(PARAM_$(1))) -Mdir $$(@D) > $$(@D)/build.log 2>&1 || \
	  { tail -30 $$(@D)/build.log; exit 1; }

.PHONY: param-build_$(1) test-param_$(1)
param-build_$(1):
	@mkdir -p $(PARAM_BUILD)
	flock $(PARAM_BUILD)/$(1).lock $(MAKE) --no-print-directory -C $(CEL_ROOT) $(PARAM_BUILD)/$(1)/Vcel_top_tb
test-param_$(1): $(addprefix test-param_$(1).,$(PARAM_TESTS))
endef

# $(call param_test_rule,build,test)
define param_test_rule
.PHONY: test-param_$(1).$(2)
test-param_$(1).$(2): param-build_$(1)
	$(PARAM_BUILD)/$(1)/Vcel_top_tb +test=$(2) $(TOP_RUN_ARGS) $(call param_args,$(1))
endef

$(foreach b,$(PARAM_BUILDS),$(eval $(call param_rule,$(b)))\
  $(foreach t,$(PARAM_TESTS),$(eval $(call param_test_rule,$(b),$(t)))))

TESTS += $(foreach b,$(PARAM_BUILDS),$(addprefix param_$(b).,$(PARAM_TESTS)))
