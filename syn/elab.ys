# ============================================================================
# elab.ys : whole-design elaboration checks
# ============================================================================
read_slang -f rtl/tdmc_top.f --top tdmc_top
hierarchy -check -top tdmc_top
proc
flatten
opt_clean

# Undriven, multiply driven and combinational loops
check -assert

# No latch anywhere
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
