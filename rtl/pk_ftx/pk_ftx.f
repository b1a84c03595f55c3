rtl/pk_ftx/pk_ftx_txq.sv
rtl/pk_ftx/pk_ftx_link.sv
rtl/pk_ftx/pk_ftx_reach.sv
rtl/pk_ftx/pk_ftx_store.sv
rtl/pk_ftx/pk_ftx_head.sv
rtl/pk_ftx/pk_ftx_lb.sv
rtl/pk_ftx/pk_ftx_pool.sv
rtl/pk_ftx/pk_ftx.sv
