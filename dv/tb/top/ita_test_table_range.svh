// ita_test_table_range: the size of every indexed table as its unit's chapter gives it, seen
// through the table-access window of AXI4-Lite: a read of the last entry is answered without
// the error flag (OKAY), a read of the first index past the end with the error flag (SLVERR,
// TA_STATUS.ERR), and a write past the end with the error flag too, for both shipped
// configurations. A random entry inside each table is read as well.
// Table sizes (typed in from the chapters, not read from the design):
//   resolver chapter, "Tables": TBL_RSV_VLAN CFG.VLANS, TBL_RSV_PORT all ports (MAC ports and
//   the CPU port), TBL_RSV_PCP_MAP 8, TBL_RSV_DSCP_MAP 64, TBL_RSV_NHOP CFG.NHOPS,
//   TBL_RSV_GROUP CFG.NGROUPS, TBL_RSV_CONFIG 1;
//   replicator chapter: TBL_MCR_LIST CFG.REP_ENTRIES;
//   buffer manager chapter: TBL_BM_QADM one per global queue id, TBL_BM_PADM all ports;
//   queue manager chapter: TBL_QM_QUEUE one per global queue id;
//   scheduler chapter: TBL_SCH_QUEUE one per global queue id, TBL_SCH_PORT all ports;
//   editor chapter: TBL_PED_NHOP two words (halves) per next hop, 2 x CFG.NHOPS;
//   exact-match chapter: TBL_EM_CAM CFG.MAC_CAM;
//   observability chapters: TBL_OBS_CAP_META CFG.CAPTURE, TBL_OBS_TRC_REC CFG.TRACE_RECORDS.
// Every access goes through ita_reg_layer::ta_access, which counts an unexpected response or
// status as an error of the run.
class ita_test_table_range extends ita_test_base;
  typedef struct {
    ita_pkg::table_id_e tbl;
    int unsigned        entries;
    bit                 writable;
  } tbl_size_t;

  int unsigned n_checked;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("table_range", cfg);
    n_checked = 0;
  endfunction

  local function void sizes(ref tbl_size_t q[$]);
    int unsigned all_ports;
    int unsigned queues;
    all_ports = c.NPORTS + 1;
    queues = all_ports * c.NQUEUES;
    q.push_back('{ita_pkg::TBL_RSV_VLAN, c.VLANS, 1'b1});
    q.push_back('{ita_pkg::TBL_RSV_PORT, all_ports, 1'b1});
    q.push_back('{ita_pkg::TBL_RSV_PCP_MAP, 8, 1'b1});
    q.push_back('{ita_pkg::TBL_RSV_DSCP_MAP, 64, 1'b1});
    q.push_back('{ita_pkg::TBL_RSV_NHOP, c.NHOPS, 1'b1});
    q.push_back('{ita_pkg::TBL_RSV_GROUP, c.NGROUPS, 1'b1});
    q.push_back('{ita_pkg::TBL_RSV_CONFIG, 1, 1'b1});
    q.push_back('{ita_pkg::TBL_MCR_LIST, c.REP_ENTRIES, 1'b1});
    q.push_back('{ita_pkg::TBL_BM_QADM, queues, 1'b1});
    q.push_back('{ita_pkg::TBL_BM_PADM, all_ports, 1'b1});
    q.push_back('{ita_pkg::TBL_QM_QUEUE, queues, 1'b0});
    q.push_back('{ita_pkg::TBL_SCH_QUEUE, queues, 1'b1});
    q.push_back('{ita_pkg::TBL_SCH_PORT, all_ports, 1'b1});
    q.push_back('{ita_pkg::TBL_PED_NHOP, 2 * c.NHOPS, 1'b1});
    q.push_back('{ita_pkg::TBL_EM_CAM, c.MAC_CAM, 1'b1});
    q.push_back('{ita_pkg::TBL_OBS_CAP_META, c.CAPTURE, 1'b0});
    q.push_back('{ita_pkg::TBL_OBS_TRC_REC, c.TRACE_RECORDS, 1'b0});
  endfunction

  // One access with the expected error flag; the register layer checks the AXI response and
  // TA_STATUS and counts a mismatch as an error of the run.
  local task check_one(ita_pkg::table_id_e tbl, int unsigned index, bit wr, bit expect_err,
                       input bit [127:0] wdata, output bit [127:0] rd);
    bit err;
    int unsigned errs0;
    errs0 = env.regs.errors;
    env.regs.ta_access(tbl, index, wr, 1'b0, wdata, rd, err, expect_err);
    n_checked++;
    if (env.regs.errors != errs0)
      $display(
          "%s: %s index %0d %s: error flag %0d, expected %0d",
          name,
          tbl.name(),
          index,
          wr ? "write" : "read",
          err,
          expect_err
      );
  endtask

  virtual task body();
    tbl_size_t q[$];
    reset_all(40, 20);
    init();
    sizes(q);
    foreach (q[i]) begin
      bit [127:0] last;
      bit [127:0] rd;
      check_one(q[i].tbl, q[i].entries - 1, 1'b0, 1'b0, '0, last);
      check_one(q[i].tbl, $urandom_range(q[i].entries - 1), 1'b0, 1'b0, '0, rd);
      check_one(q[i].tbl, q[i].entries, 1'b0, 1'b1, '0, rd);
      // A write past the end is refused; the last entry written back with the value it
      // holds is accepted (a value the table itself gave).
      check_one(q[i].tbl, q[i].entries, 1'b1, 1'b1, last, rd);
      if (q[i].writable) check_one(q[i].tbl, q[i].entries - 1, 1'b1, 1'b0, last, rd);
    end
    $display("%s: %0d table accesses checked over %0d tables", name, n_checked, q.size());
    if (n_checked < 4 * q.size()) fail("fewer accesses than the tables need");
  endtask
endclass : ita_test_table_range
