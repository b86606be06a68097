# Elaboration check: the whole design reads, and has no latch, loop,
# undriven or multiply driven net
yosys read_slang --top ev_top -f rtl/ev_top.f
yosys hierarchy -check -top ev_top
yosys proc
yosys opt_clean

# latches
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr}

# loops, undriven and multiply driven nets
yosys check -assert
