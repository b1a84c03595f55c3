rtl/pk_voq/pk_voq_enq.sv
rtl/pk_voq/pk_voq_pend_bank.sv
rtl/pk_voq/pk_voq_pend.sv
rtl/pk_voq/pk_voq_cin.sv
rtl/pk_voq/pk_voq_credit.sv
rtl/pk_voq/pk_voq_burst.sv
rtl/pk_voq/pk_voq.sv
