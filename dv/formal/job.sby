# eu_job with its register file, every descriptor path (validation failure,
# fetch error, abort, data error, flush) and a free APB side.
#
# Assumptions:
#   rst_ni is low in the first cycle only.
#   APB inputs, the descriptor contents, error responses in their windows
#   and the unit results are free.
#   The read engine returns exactly the beats of each fetch command (six,
#   eleven, or the one beat at 0xB0), LAST on the final one, all lanes
#   valid, and reports an error beat of the fetch on rd_err with the
#   descriptor client. Data errors come only between job_start and the
#   completion command, and a completion-write error only with its
#   acknowledgement, which follows the two completion beats.
#   win_done, dop_done and rng_done come only after their start pulse and
#   before a flush.
#   Every request waits at most EU_FV_SLACK (1) cycles: command and beat
#   readiness, descriptor beats, the fetch error report, the three done
#   pulses, the completion acknowledgement, and units_idle, rd_idle, wr_idle
#   and rd_idle with wr_idle each being high. The completion command must
#   then come within EU_JOB_BOUND (47) cycles of the fetch.

[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -D EU_FV_SLACK=1 -D EU_JOB_BOUND=47 -I @RTL@/common --top fv_job @RTL@/eu_pkg.sv @RTL@/job/eu_job_regs.sv @RTL@/job/eu_job.sv @DV@/eu_job_sva.sv @DV@/fv_job.sv
prep -top fv_job
