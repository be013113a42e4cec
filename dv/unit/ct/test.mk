# =============================================================================
# test.mk : corner-turn unit tests
# =============================================================================

CT_RTL := $(PKG_RTL) $(COMMON_RTL) $(shell cat rtl/ct/ct.f)

TESTS += tb_ct tb_ct_macros

tb_ct: TB_TOP  = tb_ct
tb_ct: TB_SRCS = $(CT_RTL) dv/unit/ct/tb_ct.sv
tb_ct:
	@$(VERILATOR_TEST)

# Banks on the ASAP7 macro models, without the long throughput jobs
tb_ct_macros: TB_TOP     = tb_ct
tb_ct_macros: TB_SRCS    = $(MACROS) $(CT_RTL) dv/unit/ct/tb_ct.sv
tb_ct_macros: TB_DEFINES = +define+EU_ASAP7_MACROS
tb_ct_macros: TB_ARGS    = +no_rate
tb_ct_macros:
	@$(VERILATOR_TEST)
