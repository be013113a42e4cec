# =============================================================================
# test.mk : eu_cm unit test
# =============================================================================

CM_RTL := $(shell cat rtl/cm/cm.f)
CM_LIB := $(BUILD)/tb_cm/lib/libcm_model.a

# The model is C, so gcc builds it into a library for the Verilator link
$(CM_LIB): $(MODEL_SRC) $(MODEL_HDR)
	@rm -rf $(@D) && mkdir -p $(@D)
	cd $(@D) && gcc -O2 -Wall -Wextra -I$(abspath include) -I$(abspath dv/model) \
	  -I$(SVDPI_INC) -c $(abspath $(MODEL_SRC))
	ar rcs $@ $(@D)/*.o

TESTS += tb_cm

# Verilator's own make does not see the library, so the binary is removed to
# have it linked again
tb_cm: TB_TOP      = tb_cm
tb_cm: TB_SRCS     = $(PKG_RTL) $(COMMON_RTL) $(CM_RTL) dv/unit/cm/tb_cm.sv dv/formal/eu_cm_sva.sv \
                     dv/unit/cm/cm_ref.c \
                     $(abspath $(CM_LIB))
tb_cm: TB_INCLUDES = -LDFLAGS -lm
tb_cm: $(CM_LIB)
	@rm -f $(BUILD)/$@/obj/sim
	@$(VERILATOR_TEST)
