rtl/pkg/pk_pkg.sv
-f rtl/lib.f
-f rtl/pk_regs/pk_regs.f
-f rtl/pk_ing_rx/pk_ing_rx.f
-f rtl/pk_buf/pk_buf.f
-f rtl/pk_voq/pk_voq.f
-f rtl/pk_ing_sched/pk_ing_sched.f
-f rtl/pk_seg/pk_seg.f
-f rtl/pk_ftx/pk_ftx.f
-f rtl/pk_frx/pk_frx.f
-f rtl/pk_reo/pk_reo.f
-f rtl/pk_egr_tx/pk_egr_tx.f
-f rtl/pk_egr_sched/pk_egr_sched.f
-f rtl/pk_ctl/pk_ctl.f
rtl/pk_fic.sv
