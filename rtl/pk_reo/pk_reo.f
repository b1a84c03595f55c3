rtl/pk_reo/pk_reo_pkg.sv
rtl/pk_reo/pk_reo_queue.sv
rtl/pk_reo/pk_reo_slots.sv
rtl/pk_reo/pk_reo_age.sv
rtl/pk_reo/pk_reo_ctx.sv
rtl/pk_reo/pk_reo_walk.sv
rtl/pk_reo/pk_reo_fetch.sv
rtl/pk_reo/pk_reo_parse.sv
rtl/pk_reo/pk_reo_align.sv
rtl/pk_reo/pk_reo.sv
