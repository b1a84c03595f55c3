rtl/pk_ing_sched/pk_ing_sched.sv
