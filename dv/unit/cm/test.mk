# =============================================================================
# test.mk : eu_cm unit test
# =============================================================================

CM_RTL := $(shell cat rtl/cm/cm.f)

TESTS += tb_cm

tb_cm: TB_TOP  = tb_cm
tb_cm: TB_SRCS = $(PKG_RTL) $(COMMON_RTL) $(CM_RTL) dv/unit/cm/tb_cm.sv dv/unit/cm/cm_ref.c
tb_cm:
	@$(VERILATOR_TEST)
