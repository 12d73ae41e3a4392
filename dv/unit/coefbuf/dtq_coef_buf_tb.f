+incdir+rtl/common
rtl/dtq_pkg.sv
rtl/common/dtq_fifo.sv
rtl/common/dtq_ram_1rw.sv
-f rtl/coefbuf/dtq_coef_buf.f
rtl/check/dtq_coef_pages_check.sv
dv/unit/coefbuf/dtq_coef_buf_tb.sv
