# =============================================================================
# test.mk : common library tests
# =============================================================================

COMMON_TB := $(sort $(wildcard dv/unit/common/tb_*.sv))

TESTS += tb_common tb_common_macros

tb_common: TB_TOP  = tb_common
tb_common: TB_SRCS = $(COMMON_RTL) $(COMMON_TB) dv/formal/eu_fifo_sva.sv dv/formal/eu_rr_arb_sva.sv
tb_common:
	@$(VERILATOR_TEST)

tb_common_macros: TB_TOP     = tb_common
tb_common_macros: TB_SRCS    = $(MACROS) $(COMMON_RTL) $(COMMON_TB)
tb_common_macros: TB_DEFINES = +define+EU_ASAP7_MACROS
tb_common_macros:
	@$(VERILATOR_TEST)
