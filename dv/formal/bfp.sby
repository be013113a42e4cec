# eu_bfp_pkg's encode and decode, over every block of four 16-bit values and
# every 32-bit word. The design has no state, so each task is decided at
# step 0 with all inputs free.
#
# expo   bfp_expo_fits, bfp_expo_least
# round  bfp_round_error, bfp_round_even
# exact  bfp_exact
# decode bfp_decode_value
#
# Undefined constants become free values before prep, so a path that leaves
# a result undefined fails the value checks instead of being folded away.

[tasks]
expo
round
exact
decode

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
expo: read_slang -D FORMAL -D SYNTHESIS -G CheckRound=0 -G CheckExact=0 -G CheckDecode=0 --top fv_bfp @RTL@/eu_pkg.sv @RTL@/common/eu_bfp_pkg.sv @DV@/eu_bfp_sva.sv @DV@/fv_bfp.sv
round: read_slang -D FORMAL -D SYNTHESIS -G CheckExponent=0 -G CheckExact=0 -G CheckDecode=0 --top fv_bfp @RTL@/eu_pkg.sv @RTL@/common/eu_bfp_pkg.sv @DV@/eu_bfp_sva.sv @DV@/fv_bfp.sv
exact: read_slang -D FORMAL -D SYNTHESIS -G CheckExponent=0 -G CheckRound=0 -G CheckDecode=0 --top fv_bfp @RTL@/eu_pkg.sv @RTL@/common/eu_bfp_pkg.sv @DV@/eu_bfp_sva.sv @DV@/fv_bfp.sv
decode: read_slang -D FORMAL -D SYNTHESIS -G CheckExponent=0 -G CheckRound=0 -G CheckExact=0 --top fv_bfp @RTL@/eu_pkg.sv @RTL@/common/eu_bfp_pkg.sv @DV@/eu_bfp_sva.sv @DV@/fv_bfp.sv
proc
setundef -anyseq
prep -top fv_bfp
