rtl/coefbuf/dtq_coef_pages.sv
rtl/coefbuf/dtq_coef_writer.sv
rtl/coefbuf/dtq_coef_walker.sv
rtl/coefbuf/dtq_coef_reader.sv
rtl/coefbuf/dtq_coef_buf.sv
