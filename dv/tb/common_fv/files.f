../../formal/ita_rr_arb/ita_rr_arb_fv.sv
../../formal/ita_credit_cnt/ita_credit_cnt_fv.sv
../../formal/ita_sync_fifo/ita_sync_fifo_fv.sv
../../formal/ita_skid_buf/ita_skid_buf_fv.sv
../../formal/ita_async_fifo/ita_async_fifo_fv.sv
../../formal/ita_ram_fifo/ita_ram_fifo_fv.sv
../../formal/ita_ta_front/ita_ta_front_fv.sv
ita_fv_sva_rr_arb.sv
ita_fv_sva_credit_cnt.sv
ita_fv_sva_sync_fifo.sv
ita_fv_sva_skid_buf.sv
ita_fv_sva_async_fifo.sv
ita_fv_sva_ram_fifo.sv
ita_fv_sva_ta_front.sv
ita_tb_common_fv.sv
