# Elaboration checks, run after read_slang and hierarchy

# Elaborate processes
proc

# Report loops, undriven and multiply driven nets
check

# Fail on any latch
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Fail on any problem that check reported
check -assert
