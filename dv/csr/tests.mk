# ============================================================================
# tests.mk
# Register block tests
# ============================================================================

CSR_LIST := rtl/utm_csr_sim.f

define csr_test
$$(eval $$(call cocotb_test,$(1),utm_csr,dv/csr,test_csr,$(CSR_LIST),$(2)))
test-$(1): export UTM_DEFINES := $(2)
endef

$(eval $(call csr_test,csr_p8_o64,UTM_PORTS=8 UTM_OWNERS=64))
$(eval $(call csr_test,csr_p1_o1,UTM_PORTS=1 UTM_OWNERS=1 UTM_D=4 UTM_LEVELS=2 UTM_CACHE_BLOCKS=4))
$(eval $(call csr_test,csr_p3_o5,UTM_PORTS=3 UTM_OWNERS=5 UTM_D=8 UTM_LEVELS=3 UTM_CACHE_BLOCKS=16))

# registers and ingress together: NOW against commands inside ingress
CSR_INGRESS_LIST := dv/csr/csr_ingress_sim.f

$(eval $(call cocotb_test,csr_ingress_p3_o5,utm_csr_ingress_bench,dv/csr,test_csr_ingress,$(CSR_INGRESS_LIST),UTM_PORTS=3 UTM_OWNERS=5 UTM_D=8 UTM_LEVELS=3))
test-csr_ingress_p3_o5: export UTM_DEFINES := UTM_PORTS=3 UTM_OWNERS=5 UTM_D=8 UTM_LEVELS=3
