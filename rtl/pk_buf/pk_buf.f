rtl/pk_buf/pk_buf_wr.sv
rtl/pk_buf/pk_buf_enq.sv
rtl/pk_buf/pk_buf_deq.sv
rtl/pk_buf/pk_buf_out.sv
rtl/pk_buf/pk_buf_rd.sv
rtl/pk_buf/pk_buf.sv
