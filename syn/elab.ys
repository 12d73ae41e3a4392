# =============================================================================
# elab.ys : whole-design elaboration for structural checks
# =============================================================================

read_slang -DSYNTHESIS -Irtl/common -f rtl/dtq_top.f --top dtq_top
hierarchy -check -top dtq_top
proc
tee -q -o build/elab/latches.txt select -list t:$dlatch t:$adlatch t:$dlatchsr t:$sr
opt_clean
tee -q -o build/elab/check.txt check

# Memory shapes, for the wrapper rule
memory_collect
tee -q -o build/elab/memories.il dump t:$mem_v2
