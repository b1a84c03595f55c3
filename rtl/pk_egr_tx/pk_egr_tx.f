rtl/pk_egr_tx/pk_egr_tx_queue.sv
rtl/pk_egr_tx/pk_egr_tx_read.sv
rtl/pk_egr_tx/pk_egr_tx.sv
