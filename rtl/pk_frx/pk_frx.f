rtl/pk_frx/pk_frx_stage.sv
rtl/pk_frx/pk_frx_link.sv
rtl/pk_frx/pk_frx_group.sv
rtl/pk_frx/pk_frx_read.sv
rtl/pk_frx/pk_frx.sv
