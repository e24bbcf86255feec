ita_prs_pkg.sv
ita_prs_getbyte.sv
ita_prs_hdr_bytes.sv
ita_prs_in.sv
ita_prs_eth.sv
ita_prs_vlan.sv
ita_prs_mpls.sv
ita_prs_l3.sv
ita_prs_ext.sv
ita_prs_l4.sv
ita_prs_csum_csa.sv
ita_prs_csum_acc.sv
ita_prs_breg.sv
ita_prs_res.sv
ita_prs.sv
