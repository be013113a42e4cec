# =============================================================================
# elab.ys : structural checks on the elaborated design
# =============================================================================

proc
flatten

# Undriven and multiply driven nets, combinational loops
check -assert

# Latches, and state that relies on an initial value
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
# Constant case tables become ROMs with an initial image, which is their
# content, so they are excluded.
select -assert-none a:init t:$meminit t:$meminit_v2 %u r:MEMID=*proc_rom* %d %u
