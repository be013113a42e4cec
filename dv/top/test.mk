# =============================================================================
# test.mk : model self-test and top-level tests
# =============================================================================

VERIF_DIR    ?= build/verif
VERIF_OBJ    := $(VERIF_DIR)/obj
VERIF_RTL_F  ?= rtl/eu.f
VERIF_SEED   ?= 1
VERILATOR    ?= verilator

MODEL_SRC    := dv/model/eu_mem.c dv/model/eu_model.c dv/model/eu_gen.c dv/model/eu_case.c
MODEL_HDR    := $(wildcard dv/model/*.h) include/eu_regs.h
MODEL_CFLAGS := -O2 -Wall -Wextra -Iinclude -Idv/model
TOP_TB_SRC       := dv/top/tb_dpi_pkg.sv dv/top/tb_axi_mem.sv dv/top/tb_top.sv
TOP_TB_DEPS      := $(TOP_TB_SRC) dv/top/eu_regs.svh $(MODEL_SRC) dv/model/eu_dpi.c $(MODEL_HDR) \
                $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f' 2>/dev/null) \
                $(VERIF_RTL_F)

TOP_TESTS    := ca_small go_so fft_d32 fft_d512 partial_packed unaligned_start \
                pass_select config_fail apb_regs reset_mid err_ring err_records \
                abort_mid overflow snapshots edge_mirror edge_oneside ordered_modes \
                slices scale_inv perf_aligned perf_unaligned perf_d512 edge_cut_self \
                abort_err false_alarm abort_phases

.PHONY: model_selftest top-build $(addprefix top_,$(TOP_TESTS))

# =============================================================================
# Model self-test
# =============================================================================

$(VERIF_DIR)/eu_selftest: $(MODEL_SRC) dv/model/eu_selftest.c $(MODEL_HDR)
	@mkdir -p $(@D)
	gcc $(MODEL_CFLAGS) -o $@ $(MODEL_SRC) dv/model/eu_selftest.c -lm

TESTS += model_selftest

model_selftest: $(VERIF_DIR)/eu_selftest
	@scripts/run_test.sh $@ $<

# =============================================================================
# Top-level tests, one Verilator build selected by +TEST
# =============================================================================

# The model is C, so it is compiled by gcc into a library rather than by
# Verilator, which would compile it as C++.
VERIF_LIB    := $(VERIF_DIR)/libeu_model.a
VERIF_EXTRA  ?=
SVDPI_INC    := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd

$(VERIF_LIB): $(MODEL_SRC) dv/model/eu_dpi.c $(MODEL_HDR) $(VERIF_EXTRA)
	@rm -rf $(VERIF_DIR)/lib && mkdir -p $(VERIF_DIR)/lib
	cd $(VERIF_DIR)/lib && gcc -O2 -Wall -Wextra -I$(abspath include) -I$(abspath dv/model) \
	  -I$(SVDPI_INC) -c $(abspath $(MODEL_SRC) dv/model/eu_dpi.c $(VERIF_EXTRA))
	rm -f $@ && ar rcs $@ $(VERIF_DIR)/lib/*.o

$(VERIF_OBJ)/Vtb_top: $(TOP_TB_DEPS) $(VERIF_LIB)
	@mkdir -p $(VERIF_OBJ)
	$(VERILATOR) --binary --timing --assert -j 0 -Wno-fatal --timescale 1ns/1ps \
	  --x-initial unique --x-assign unique --top-module tb_top \
	  -Mdir $(VERIF_OBJ) -o Vtb_top -f $(VERIF_RTL_F) -Idv/top \
	  $(TOP_TB_SRC) $(abspath $(VERIF_LIB)) -CFLAGS -O2 -LDFLAGS -lm \
	  > $(VERIF_DIR)/build.log 2>&1 || (tail -40 $(VERIF_DIR)/build.log; exit 1)

top-build: $(VERIF_OBJ)/Vtb_top

TESTS += $(addprefix top_,$(TOP_TESTS))

$(addprefix top_,$(TOP_TESTS)): top_%: $(VERIF_OBJ)/Vtb_top
	@scripts/run_test.sh $@ $(VERIF_OBJ)/Vtb_top +TEST=$* +SEED=$(VERIF_SEED) \
	  +verilator+seed+$(VERIF_SEED) +verilator+rand+reset+2
