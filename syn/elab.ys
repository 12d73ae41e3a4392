# =============================================================================
# elab.ys : whole-design elaboration for structural checks
# =============================================================================

read_slang -DSYNTHESIS -Irtl/common -f rtl/dtq_top.f --top dtq_top
hierarchy -check -top dtq_top
proc
opt_clean
tee -o build/elab/latches.txt select -list t:$dlatch t:$adlatch t:$dlatchsr t:$sr
flatten
opt_clean
tee -o build/elab/check.txt check
