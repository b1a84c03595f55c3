rtl/pk_ftx/pk_ftx_link.sv
rtl/pk_ftx/pk_ftx_reach.sv
rtl/pk_ftx/pk_ftx.sv
