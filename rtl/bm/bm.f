ita_bm_pkg.sv
ita_bm_align.sv
ita_bm_write.sv
ita_bm_arb.sv
ita_bm_rd.sv
ita_bm_order.sv
ita_bm_admit.sv
ita_bm_enq.sv
ita_bm_adm_cfg.sv
ita_bm_ref.sv
ita_bm_walk.sv
ita_bm_ta.sv
ita_bm_hold.sv
ita_bm_store.sv
ita_bm_release.sv
ita_bm.sv
