UNIT_TESTS += regs_header
regs_header_TOP := tb_regs_header
regs_header_FILES := dv/unit/regs_header/tb_regs_header.sv dv/unit/regs_header/regs_header.cpp
regs_header_ARGS := +incdir+rtl/include -CFLAGS -I$(CURDIR)/sw/include -CFLAGS -O0
