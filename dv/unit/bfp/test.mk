# =============================================================================
# test.mk : block-floating-point word unit test
# =============================================================================

BFP_LIB := $(BUILD)/tb_bfp/lib/libbfp_model.a

# The model is C, so gcc builds it into a library for the Verilator link
$(BFP_LIB): dv/model/eu_bfp.c dv/model/eu_bfp.h
	@rm -rf $(@D) && mkdir -p $(@D)
	cd $(@D) && gcc -O2 -Wall -Wextra -I$(abspath dv/model) -c $(abspath dv/model/eu_bfp.c)
	ar rcs $@ $(@D)/*.o

TESTS += tb_bfp

# Verilator's own make does not see the library, so the binary is removed to
# have it linked again
tb_bfp: TB_TOP  = tb_bfp
tb_bfp: TB_SRCS = $(PKG_RTL) dv/formal/eu_bfp_sva.sv dv/unit/bfp/tb_bfp.sv $(abspath $(BFP_LIB))
tb_bfp: $(BFP_LIB)
	@rm -f $(BUILD)/$@/obj/sim
	@$(VERILATOR_TEST)
