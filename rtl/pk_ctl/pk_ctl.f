rtl/pk_ctl/pk_ctl_words.sv
rtl/pk_ctl/pk_ctl_rx.sv
rtl/pk_ctl/pk_ctl_tx.sv
rtl/pk_ctl/pk_ctl_sync.sv
rtl/pk_ctl/pk_ctl_src.sv
rtl/pk_ctl/pk_ctl_dst.sv
rtl/pk_ctl/pk_ctl.sv
