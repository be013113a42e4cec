# =============================================================================
# test.mk : range-pass feed, peak confirmation and record tests
# =============================================================================

PKDET_RTL := $(shell cat rtl/pk/pk.f rtl/det/det.f)

TESTS += tb_pkdet

tb_pkdet: TB_TOP  = tb_pkdet
tb_pkdet: TB_SRCS = dv/unit/pk/waivers.vlt $(PKG_RTL) $(COMMON_RTL) $(PKDET_RTL) \
                     dv/unit/pk/tb_pkdet.sv
tb_pkdet:
	@$(VERILATOR_TEST)
