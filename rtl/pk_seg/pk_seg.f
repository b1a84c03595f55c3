rtl/pk_seg/pk_seg.sv
