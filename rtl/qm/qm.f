ita_qm_pkg.sv
ita_qm_queues.sv
ita_qm_desc.sv
ita_qm_head.sv
ita_qm.sv
