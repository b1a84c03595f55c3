rtl/pk_egr_sched/pk_egr_sched_table.sv
rtl/pk_egr_sched/pk_egr_sched_bitmap.sv
rtl/pk_egr_sched/pk_egr_sched_rsv.sv
rtl/pk_egr_sched/pk_egr_sched_account.sv
rtl/pk_egr_sched/pk_egr_sched.sv
