# =============================================================================
# test.mk : read and write engine unit tests
# =============================================================================

RD_RTL := $(shell cat rtl/rd/rd.f)
WR_RTL := $(shell cat rtl/wr/wr.f)

TESTS += tb_rd tb_wr

tb_rd: TB_TOP  = tb_rd
tb_rd: TB_SRCS = $(PKG_RTL) $(COMMON_RTL) $(RD_RTL) dv/unit/rd/tb_rd.sv \
                 $(addprefix dv/formal/,eu_fifo_sva.sv eu_rr_arb_sva.sv eu_rd_sva.sv)
tb_rd:
	@$(VERILATOR_TEST)

tb_wr: TB_TOP  = tb_wr
tb_wr: TB_SRCS = $(PKG_RTL) $(COMMON_RTL) $(WR_RTL) dv/unit/rd/tb_wr.sv \
                 $(addprefix dv/formal/,eu_fifo_sva.sv eu_rr_arb_sva.sv eu_wr_sva.sv)
tb_wr:
	@$(VERILATOR_TEST)

# Write-data FIFO on the ASAP7 register-file models
TESTS += tb_wr_macros

tb_wr_macros: TB_TOP     = tb_wr
tb_wr_macros: TB_SRCS    = $(MACROS) $(PKG_RTL) $(COMMON_RTL) $(WR_RTL) dv/unit/rd/tb_wr.sv
tb_wr_macros: TB_DEFINES = +define+EU_ASAP7_MACROS
tb_wr_macros:
	@$(VERILATOR_TEST)
