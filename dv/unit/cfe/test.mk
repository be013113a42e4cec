# =============================================================================
# test.mk : estimator and threshold unit tests
# =============================================================================

CFE_RTL := $(shell cat rtl/cfe/cfe.f rtl/thr/thr.f)

TESTS += tb_cfe tb_cfe_macros

tb_cfe: TB_TOP  = tb_cfe
tb_cfe: TB_SRCS = $(PKG_RTL) $(COMMON_RTL) $(CFE_RTL) dv/unit/cfe/tb_cfe.sv
tb_cfe:
	@$(VERILATOR_TEST)

tb_cfe_macros: TB_TOP     = tb_cfe
tb_cfe_macros: TB_SRCS    = $(MACROS) $(PKG_RTL) $(COMMON_RTL) $(CFE_RTL) dv/unit/cfe/tb_cfe.sv
tb_cfe_macros: TB_DEFINES = +define+EU_ASAP7_MACROS
tb_cfe_macros: TB_ARGS    = +jobs=40
tb_cfe_macros:
	@$(VERILATOR_TEST)

# Reduced layout build: the sizes of EU_REDUCED (RefMax 8, 64-point lines)
TESTS += tb_cfe_reduced

tb_cfe_reduced: TB_TOP     = tb_cfe
tb_cfe_reduced: TB_SRCS    = $(PKG_RTL) $(COMMON_RTL) $(CFE_RTL) dv/unit/cfe/tb_cfe.sv
tb_cfe_reduced: TB_DEFINES = +define+EU_REDUCED
tb_cfe_reduced:
	@$(VERILATOR_TEST)
