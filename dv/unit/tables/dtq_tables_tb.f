+incdir+rtl/common
rtl/dtq_pkg.sv
rtl/common/dtq_pipe_reg.sv
rtl/common/dtq_copy_reg.sv
rtl/common/dtq_ram_1r1w.sv
rtl/tables/dtq_regs.sv
rtl/tables/dtq_table_loader.sv
rtl/tables/dtq_table_store.sv
dv/unit/tables/dtq_tables_tb.sv
