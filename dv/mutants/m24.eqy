# =============================================================================
# m24.eqy : walker against mutant m24, from reset
# =============================================================================
# The gate reads the copy that dv/mutants/run.sh m24 leaves in build/mutants.
# Every register starts at zero in both designs and rst_ni stays a free
# input, so the proof covers every input sequence that begins with a reset.

[gold]
read_slang -DSYNTHESIS -Irtl/common rtl/dtq_pkg.sv rtl/common/dtq_fifo.sv rtl/coefbuf/dtq_coef_walker.sv --top dtq_coef_walker
prep -flatten -top dtq_coef_walker
memory_map
setundef -zero -init

[gate]
read_slang -DSYNTHESIS -Irtl/common rtl/dtq_pkg.sv rtl/common/dtq_fifo.sv build/mutants/m24/rtl/coefbuf/dtq_coef_walker.sv --top dtq_coef_walker
prep -flatten -top dtq_coef_walker
memory_map
setundef -zero -init

# Ports only, so the walk state stays inside each partition
[match *]
nodefault
gold-match /[a-z_]+_n?[io]/

# Unbounded proof of every output bit
[strategy pdr]
use sby
engine abc pdr
xprop off
