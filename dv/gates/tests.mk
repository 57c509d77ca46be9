# ============================================================================
# tests.mk
# Gate-level tests of the synthesized d4l2 build
# ============================================================================

# The d4l2 build is the smallest whole design. The directed test takes about
# twenty minutes on the netlist, so these runs stay out of the CI's test list.
GATES_BUILD := rtl/build_d4l2.f

$(eval $(call gates_cocotb_test,gates-statuses,dv/gates,test_gates$(comma)test_top,dv/gates/cells.f))
test-gates-statuses: export UTM_GEOMETRY = 4,2,8,64,64
test-gates-statuses: export COCOTB_TEST_FILTER = Statuses

$(eval $(call gates_sv_test,gates-reset,tb_utm_gates_reset,dv/gates/reset.f))
