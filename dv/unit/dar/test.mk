# =============================================================================
# test.mk : eu_dar unit test
# =============================================================================

DAR_RTL := $(shell cat rtl/dar/dar.f)
DAR_C   := dv/model/eu_dar.c dv/unit/dar/dar_ref.c dv/unit/dar/dar_dpi.c
DAR_LIB := $(BUILD)/tb_dar/lib/libdar_model.a

# The model and the memory are C, so gcc builds them into a library for the
# Verilator link
$(DAR_LIB): $(DAR_C) dv/model/eu_dar.h dv/unit/dar/dar_ref.h
	@rm -rf $(@D) && mkdir -p $(@D)
	cd $(@D) && gcc -O2 -Wall -Wextra -I$(abspath dv/model) -I$(abspath dv/unit/dar) \
	  -c $(abspath $(DAR_C))
	ar rcs $@ $(@D)/*.o

TESTS += tb_dar

# Verilator's own make does not see the library, so the binary is removed to
# have it linked again
tb_dar: TB_TOP  = tb_dar
tb_dar: TB_SRCS = $(PKG_RTL) rtl/common/eu_fifo.sv $(DAR_RTL) dv/unit/dar/tb_dar.sv dv/formal/eu_dar_sva.sv \
                  $(abspath $(DAR_LIB))
tb_dar: $(DAR_LIB)
	@rm -f $(BUILD)/$@/obj/sim
	@$(VERILATOR_TEST)
