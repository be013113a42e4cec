# =============================================================================
# test.mk : job control unit test
# =============================================================================

TESTS += tb_job

tb_job: TB_TOP  = tb_job
tb_job: TB_SRCS = $(PKG_RTL) $(COMMON_RTL) $(shell cat rtl/job/job.f) dv/unit/job/tb_job.sv \
                  dv/formal/eu_job_sva.sv
tb_job:
	@$(VERILATOR_TEST)
