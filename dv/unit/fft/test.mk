# =============================================================================
# test.mk : eu_fft unit tests
# =============================================================================

FFT_RTL := $(shell cat rtl/fft/fft.f)
FFT_TB  := dv/unit/fft/tb_fft.sv dv/unit/fft/fft_ref.c

TESTS += tb_fft tb_fft_macros

tb_fft: TB_TOP  = tb_fft
tb_fft: TB_SRCS = $(PKG_RTL) $(COMMON_RTL) $(FFT_RTL) $(FFT_TB)
tb_fft:
	@$(VERILATOR_TEST)

# Same test with the delay and buffer RAMs on the macro models
tb_fft_macros: TB_TOP     = tb_fft
tb_fft_macros: TB_SRCS    = $(MACROS) $(PKG_RTL) $(COMMON_RTL) $(FFT_RTL) $(FFT_TB)
tb_fft_macros: TB_DEFINES = +define+EU_ASAP7_MACROS
tb_fft_macros:
	@$(VERILATOR_TEST)
