rtl/pk_seg/pk_seg_pack.sv
rtl/pk_seg/pk_seg.sv
