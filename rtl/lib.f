rtl/lib/pk_sync.sv
rtl/lib/pk_ram_sp.sv
rtl/lib/pk_ram_1r1w.sv
rtl/lib/pk_fifo.sv
rtl/lib/pk_shift_fifo.sv
rtl/lib/pk_fifo_ram.sv
rtl/lib/pk_skid.sv
rtl/lib/pk_cdc_req.sv
rtl/lib/pk_crc32_step.sv
rtl/lib/pk_find_next.sv
rtl/lib/pk_rr_arb.sv
rtl/lib/pk_page_mem.sv
