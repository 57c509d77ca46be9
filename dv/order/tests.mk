# ============================================================================
# tests.mk
# Operation window tests
# ============================================================================

ORDER_LIST := rtl/utm_order_sim.f

define order_test
$$(eval $$(call cocotb_test,$(1),utm_order,dv/order,test_order,$(ORDER_LIST),$(2)))
test-$(1): export UTM_DEFINES := $(2)
endef

# A full window takes four ports or more, because each port has at most 16
# commands open.
$(eval $(call order_test,order_d4_l2,UTM_D=4 UTM_LEVELS=2 UTM_PORTS=4))
$(eval $(call order_test,order_d8_l3,UTM_D=8 UTM_LEVELS=3 UTM_PORTS=8))
$(eval $(call order_test,order_d32_l4,UTM_D=32 UTM_LEVELS=4 UTM_PORTS=8))
$(eval $(call order_test,order_d64_l2,UTM_D=64 UTM_LEVELS=2 UTM_PORTS=5))

# The leaf-cache model of this run breaks the result order on purpose, so the
# run must end on the checker's a_result_in_order and on nothing else. Its
# simulator target is kept out of make test and judged by the one below,
# which times it as one line of its own, so the CI times do not count the
# expected failure.
$(eval $(call cocotb_test,order_protocol_run,utm_order,dv/order,test_order_protocol,$(ORDER_LIST),UTM_D=4 UTM_LEVELS=2 UTM_PORTS=4))
test-order_protocol_run: export UTM_DEFINES := UTM_D=4 UTM_LEVELS=2 UTM_PORTS=4
TESTS := $(filter-out test-order_protocol_run,$(TESTS))

TESTS += test-order_protocol_d4_l2
.PHONY: test-order_protocol_d4_l2
test-order_protocol_d4_l2:
	@mkdir -p $(BUILD)/test/order_protocol_run
	@rm -f $(addprefix $(BUILD)/test/order_protocol_run/,sim.rc sim.log results.xml)
	@$(MAKE) --no-print-directory CI_TIMES= test-order_protocol_run \
	  > $(BUILD)/test/order_protocol_run/make.log 2>&1 || true
	@$(PYTHON) dv/order/expect_assertion.py $(BUILD)/test/order_protocol_run a_result_in_order
