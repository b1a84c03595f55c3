rtl/pk_ing_sched/pk_ing_sched_park.sv
rtl/pk_ing_sched/pk_ing_sched.sv
