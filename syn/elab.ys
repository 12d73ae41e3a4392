# =============================================================================
# elab.ys : whole-design elaboration for structural checks
# =============================================================================

# Each report is printed into the log between markers rather than written to a
# file of its own. The log is the one path the caller chooses (yosys -l), so
# the reports land wherever BUILD points, and check_elab.py splits them out
# beside the log.

read_slang -DSYNTHESIS -Irtl/common -f rtl/dtq_top.f --top dtq_top
hierarchy -check -top dtq_top
proc

# Latches
log elab report begin: latches
select -list t:$dlatch t:$adlatch t:$dlatchsr t:$sr
log elab report end: latches

# Drivers and loops
opt_clean
log elab report begin: check
check
log elab report end: check

# Memory shapes, for the wrapper rule
memory_collect
log elab report begin: memories
dump t:$mem_v2
log elab report end: memories
