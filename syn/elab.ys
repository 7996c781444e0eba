# Structural check of the whole design
read_slang --unroll-limit 1000000 -D CZF_LAYOUT -f rtl/czf.f --top czf_top
hierarchy -check -top czf_top
proc
opt_clean

# Fail on any latch
select -assert-none t:$dlatch t:$adlatch t:$sr t:$dlatchsr

# Fail on loops, multiple drivers and used but undriven wires
check -assert

stat
