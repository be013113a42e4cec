# =============================================================================
# elab.ys : structural checks on the elaborated design
# =============================================================================

proc
flatten

# Undriven and multiply driven nets, combinational loops
check -assert

# Latches, and state that relies on an initial value
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
select -assert-none a:init t:$meminit t:$meminit_v2
