# =============================================================================
# test.mk : eu_nci unit test
# =============================================================================

NCI_RTL := $(shell cat rtl/nci/nci.f)

TESTS += tb_nci

tb_nci: TB_TOP  = tb_nci
tb_nci: TB_SRCS = $(PKG_RTL) $(COMMON_RTL) $(NCI_RTL) dv/unit/nci/tb_nci.sv dv/formal/eu_nci_sva.sv
tb_nci: TB_ARGS = +seed=$(SEED)
tb_nci:
	@$(VERILATOR_TEST)
