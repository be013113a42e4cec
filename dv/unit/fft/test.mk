# =============================================================================
# test.mk : eu_fft unit tests
# =============================================================================

FFT_RTL := $(shell cat rtl/fft/fft.f)
FFT_TB  := dv/unit/fft/tb_fft.sv dv/unit/fft/fft_ref.c
FFT_LIB := $(BUILD)/fft_lib/libfft_bfp.a

# The model's block-floating-point code is C, so gcc builds it into a library
# for the Verilator link
$(FFT_LIB): dv/model/eu_bfp.c dv/model/eu_bfp.h
	@rm -rf $(@D) && mkdir -p $(@D)
	cd $(@D) && gcc -O2 -Wall -Wextra -I$(abspath dv/model) -c $(abspath dv/model/eu_bfp.c)
	ar rcs $@ $(@D)/*.o

TESTS += tb_fft tb_fft_macros

# Verilator's own make does not see the library, so the binary is removed to
# have it linked again
tb_fft: TB_TOP  = tb_fft
tb_fft: TB_SRCS = $(PKG_RTL) $(COMMON_RTL) $(FFT_RTL) $(FFT_TB) $(abspath $(FFT_LIB))
tb_fft: $(FFT_LIB)
	@rm -f $(BUILD)/$@/obj/sim
	@$(VERILATOR_TEST)

# Same test with the delay and buffer RAMs on the macro models
tb_fft_macros: TB_TOP     = tb_fft
tb_fft_macros: TB_SRCS    = $(MACROS) $(PKG_RTL) $(COMMON_RTL) $(FFT_RTL) $(FFT_TB) $(abspath $(FFT_LIB))
tb_fft_macros: TB_DEFINES = +define+EU_ASAP7_MACROS
tb_fft_macros: $(FFT_LIB)
	@rm -f $(BUILD)/$@/obj/sim
	@$(VERILATOR_TEST)
