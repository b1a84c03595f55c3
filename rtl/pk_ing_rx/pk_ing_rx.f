rtl/pk_ing_rx/pk_ing_rx_pool.sv
rtl/pk_ing_rx/pk_ing_rx_rel.sv
rtl/pk_ing_rx/pk_ing_rx_dev.sv
rtl/pk_ing_rx/pk_ing_rx_port.sv
rtl/pk_ing_rx/pk_ing_rx_beats.sv
rtl/pk_ing_rx/pk_ing_rx_adm.sv
rtl/pk_ing_rx/pk_ing_rx.sv
