// ita_tb_prs_probe_if: what the parser testbench reads from inside the parser: each stage's
// same-type collision output (o_coll of the stage interface, header parser chapter, "Stage
// chain and the stage interface"). The environment counts the cycles in which each is high.
interface ita_tb_prs_probe_if (
    input logic clk
);
  localparam int unsigned NSTAGES = 9;  // Ethernet, tag, tag, label, label, L3, ext, ext, L4

  logic [NSTAGES-1:0] coll;  // the stages' collision outputs
endinterface : ita_tb_prs_probe_if
