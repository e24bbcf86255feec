ita_common_pkg.sv
ita_ram_1p.sv
ita_ram_1r1w.sv
ita_ram_2c.sv
ita_sync_2ff.sv
ita_reset_sync.sv
ita_cdc_handshake.sv
ita_async_fifo.sv
ita_sync_fifo.sv
ita_skid_buf.sv
ita_rr_arb.sv
ita_credit_cnt.sv
ita_ram_fifo.sv
ita_ta_front.sv
ita_tap_reg.sv
