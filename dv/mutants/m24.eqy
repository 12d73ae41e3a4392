# =============================================================================
# m24.eqy : walker against mutant m24, from reset
# =============================================================================
# The gate reads the copy that dv/mutants/run.sh m24 leaves in build/mutants.
# Both designs start from the state after one reset cycle. Registers without
# reset start at zero in both, so only the reset term of the mutant differs.

[gold]
read_slang -DSYNTHESIS -Irtl/common rtl/dtq_pkg.sv rtl/common/dtq_fifo.sv rtl/coefbuf/dtq_coef_walker.sv --top dtq_coef_walker
prep -flatten -top dtq_coef_walker
memory_map
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w
setundef -zero -init

[gate]
read_slang -DSYNTHESIS -Irtl/common rtl/dtq_pkg.sv rtl/common/dtq_fifo.sv build/mutants/m24/rtl/coefbuf/dtq_coef_walker.sv --top dtq_coef_walker
prep -flatten -top dtq_coef_walker
memory_map
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w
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
