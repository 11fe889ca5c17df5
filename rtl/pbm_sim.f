+incdir+rtl
rtl/pbm_pkg.sv
rtl/pbm_ram_1r1w.sv
rtl/pbm_fifo.sv
rtl/pbm_regs.sv
rtl/pbm_ingress.sv
rtl/pbm_tail_writer.sv
rtl/pbm_page_alloc.sv
rtl/pbm_lookahead.sv
rtl/pbm_replenish.sv
rtl/pbm_mem_port.sv
rtl/pbm_head_egress.sv
rtl/pbm_top.sv
