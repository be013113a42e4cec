# =============================================================================
# test.mk : eu_ang unit tests
# =============================================================================

# =============================================================================
# eu_ang against the reference model
# =============================================================================

ANG_RTL   = $(if $(wildcard rtl/ang/ang.f),$(shell cat rtl/ang/ang.f),$(sort $(wildcard rtl/ang/*.sv)))
ANG_FFT   := rtl/fft/eu_fft_pkg.sv rtl/fft/eu_fft_twiddle.sv
ANG_TB    := dv/unit/ang/tb_ang.sv
ANG_LIB   := $(BUILD)/tb_ang/lib/libang_model.a
ANG_C_SRC := $(MODEL_SRC) dv/unit/ang/ang_dpi.c

# The model is C, so gcc builds it into a library for the Verilator link
$(ANG_LIB): $(ANG_C_SRC) $(MODEL_HDR)
	@rm -rf $(@D) && mkdir -p $(@D)
	cd $(@D) && gcc -O2 -Wall -Wextra -I$(abspath include) -I$(abspath dv/model) \
	  -I$(SVDPI_INC) -c $(abspath $(ANG_C_SRC))
	ar rcs $@ $(@D)/*.o

TESTS += tb_ang

# Verilator's own make does not see the library, so the binary is removed to
# have it linked again
tb_ang: TB_TOP      = tb_ang
tb_ang: TB_SRCS     = dv/unit/ang/waivers.vlt $(PKG_RTL) $(COMMON_RTL) $(filter-out $(ANG_RTL),$(ANG_FFT)) $(ANG_RTL) $(ANG_TB) \
                      dv/formal/eu_ang_sva.sv dv/formal/eu_ang_eng_sva.sv $(abspath $(ANG_LIB))
tb_ang: TB_INCLUDES = -LDFLAGS -lm
tb_ang: TB_ARGS     = +seed=$(SEED)
tb_ang: $(ANG_LIB)
	@rm -f $(BUILD)/$@/obj/sim
	@$(VERILATOR_TEST)

# =============================================================================
# Engine alone against its own reference of steps 4 to 7
# =============================================================================

ANG_ENG_RTL := rtl/fft/eu_fft_pkg.sv rtl/fft/eu_fft_twiddle.sv rtl/ang/eu_ang_pkg.sv rtl/ang/eu_ang_bfly.sv \
               rtl/ang/eu_ang_pow.sv rtl/ang/eu_ang_lq.sv rtl/ang/eu_ang_eng.sv
ANG_ENG_TB  := dv/unit/ang/tb_ang_eng.vlt dv/unit/ang/tb_ang_eng.sv dv/unit/ang/ang_eng_ref.c

TESTS += tb_ang_eng

tb_ang_eng: TB_TOP  = tb_ang_eng
tb_ang_eng: TB_SRCS = $(PKG_RTL) $(COMMON_RTL) $(ANG_ENG_RTL) $(ANG_ENG_TB) dv/formal/eu_ang_eng_sva.sv
tb_ang_eng:
	@$(VERILATOR_TEST)
