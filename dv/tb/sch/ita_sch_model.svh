// ita_sch_model: the scheduler's decision state, written from the chapter "Egress scheduler"
// (Decision rule, Shaper, Pipeline, Hazards, Tables), cycle by cycle.
//
// eval() computes the terms of cycle t from the state of cycle t and that cycle's inputs
// (occupancy, the request on the output, pause): per queue available, shaper open, deficit
// > 0, eligible; per port the queue stage's next choice and round start, and the port stage's
// ready. advance() moves the state to t+1 with the decision the unit made in t (the request it
// put out in t+1), the dequeue response of t (charge capture), the credit returns of t and a
// configuration write of t. The port round robin is not predicted: the environment checks
// that a decision goes to a ready port, with the model's choice of queue, that no cycle with
// a ready port passes without a decision, and the wait bound.
class ita_sch_model;
  // Configuration registers
  bit q_dwrr[TQ];
  bit q_en[TQ];
  int q_w[TQ];
  longint q_rate[TQ];
  longint q_burst[TQ];
  bit p_en[NP];
  int p_qs[NP];
  int p_ovh[NP];
  longint p_rate[NP];
  longint p_burst[NP];
  // State registers
  longint q_tok[TQ];  // bytes x 4096
  bit q_owed[TQ];
  bit q_en_prev[TQ];
  longint q_def[TQ];
  longint p_tok[NP];
  bit p_owed[NP];
  bit p_en_prev[NP];
  int credits[NP];
  int busy[NP];  // cycles of the busy window left
  int ptr[NP];
  bit last_dwrr[NP];
  bit ch_has[NP];  // registered choice of the queue stage
  int ch_q[NP];
  bit ch_dwrr[NP];
  // Charge capture register (the dequeue response of the previous cycle)
  bit cap_vld;
  int cap_port;
  int cap_q;
  longint cap_ls;
  longint cap_ld;
  // Terms of the evaluated cycle
  bit avail[TQ];
  bit qopen[TQ];
  bit pos[TQ];
  bit elig[TQ];
  bit popen[NP];
  bit paused[NP];
  bit ready[NP];
  bit held[NP];  // ready but for the dequeue hold
  bit round_start[NP];
  bit nx_has[NP];
  int nx_q[NP];
  bit nx_dwrr[NP];
  // Counters for cover points
  longint n_round;
  longint n_multi_round;  // round starts in the cycle after a round start of the same port
  bit prev_round[NP];

  function new();
    reset();
  endfunction

  function void reset();
    for (int g = 0; g < TQ; g++) begin
      q_dwrr[g] = 1'b0;
      q_en[g] = 1'b0;
      q_w[g] = SPEC_WEIGHT_RST;
      q_rate[g] = 0;
      q_burst[g] = 0;
      q_tok[g] = 0;
      q_owed[g] = 1'b0;
      q_en_prev[g] = 1'b0;
      q_def[g] = 0;
    end
    for (int p = 0; p < NP; p++) begin
      p_en[p] = 1'b0;
      p_qs[p] = SPEC_QSHIFT_RST;
      p_ovh[p] = 0;
      p_rate[p] = 0;
      p_burst[p] = 0;
      p_tok[p] = 0;
      p_owed[p] = 1'b0;
      p_en_prev[p] = 1'b0;
      credits[p] = SPEC_SLOTS;
      busy[p] = 0;
      ptr[p] = 0;
      last_dwrr[p] = 1'b0;
      ch_has[p] = 1'b0;
      ch_q[p] = 0;
      ch_dwrr[p] = 1'b0;
      prev_round[p] = 1'b0;
    end
    cap_vld = 1'b0;
  endfunction

  function longint quantum(int g);
    return longint'(q_w[g]) << (SPEC_QBASE + p_qs[g/QPP]);
  endfunction

  // Terms of cycle t (Decision rule 1 to 6).
  function void eval(const ref int qp[TQ], input deq_req_t req, input bit pause_in[NP],
                     input bit hold);
    for (int p = 0; p < NP; p++) begin
      int sp;
      int dw;
      bit any_e;
      sp = -1;
      dw = -1;
      any_e = 1'b0;
      for (int i = 0; i < QPP; i++) begin
        int g;
        g = p * QPP + i;
        avail[g] = (qp[g] != 0) &&
            !(req.vld && int'(req.port) == p && int'(req.queue) == i && qp[g] == 1);
        qopen[g] = !q_en[g] || (q_tok[g] >= 0);
        pos[g] = (q_def[g] > 0);
        elig[g] = avail[g] && qopen[g];
        if (elig[g] && !q_dwrr[g]) sp = i;  // highest index wins
        if (elig[g] && q_dwrr[g]) any_e = 1'b1;
      end
      for (int k = 0; k < QPP; k++) begin
        int i;
        int g;
        i = (ptr[p] + k) % QPP;
        g = p * QPP + i;
        if (dw < 0 && elig[g] && q_dwrr[g] && pos[g]) dw = i;
      end
      round_start[p] = (dw < 0) && any_e;
      nx_has[p] = (sp >= 0) || (dw >= 0);
      nx_q[p] = (sp >= 0) ? sp : ((dw >= 0) ? dw : 0);
      nx_dwrr[p] = (sp < 0) && (dw >= 0);
      paused[p] = (p < NMAC) ? pause_in[p] : 1'b0;
      popen[p] = !p_en[p] || (p_tok[p] >= 0);
      held[p] = ch_has[p] && (credits[p] > 0) && !paused[p] && popen[p] && (busy[p] == 0);
      // The queue manager's dequeue hold: no port is ready in a cycle with the hold.
      ready[p] = held[p] && !hold;
      if (!hold) held[p] = 1'b0;
    end
  endfunction

  // One token bucket (Shaper), one cycle.
  static function void shaper(bit en, bit en_prev, longint burst, longint rate, bit chg,
                              longint len, ref longint tok, ref bit owed);
    longint b;
    longint base;
    b = burst <<< SPEC_FRAC;
    if (!en) begin
      tok  = b;
      owed = 1'b0;
      return;
    end
    base = en_prev ? tok : b;
    if (chg) begin
      tok  = base - (len <<< SPEC_FRAC);
      owed = 1'b1;
    end else if (base < b) begin
      tok  = base + (owed ? 2 * rate : rate);
      owed = 1'b0;
    end else begin
      tok  = base;
      owed = 1'b0;
    end
  endfunction

  // State of t+1. gnt: the decision of t (valid, port, queue); rsp: the dequeue response of
  // t; cret: credit returns of t. Configuration writes are applied by the caller after this.
  function void advance(deq_req_t gnt, deq_rsp_t rsp, bit cret[NP]);
    int gp;
    int cp;
    int cg;
    gp = gnt.vld ? int'(gnt.port) : -1;
    cp = cap_vld ? cap_port : -1;
    cg = cap_vld ? cap_port * QPP + cap_q : -1;
    for (int p = 0; p < NP; p++) begin
      // Deficits: round start adds the quantum to the eligible members, a charge subtracts
      // the length (the charge wins over the round start); held at 0 in the SP group.
      for (int i = 0; i < QPP; i++) begin
        int g;
        g = p * QPP + i;
        if (!q_dwrr[g]) q_def[g] = 0;
        else if (g == cg && last_dwrr[p]) q_def[g] = q_def[g] - cap_ld;
        else if (round_start[p] && elig[g]) q_def[g] = q_def[g] + quantum(g);
        shaper(q_en[g], q_en_prev[g], q_burst[g], q_rate[g], g == cg, cap_ls, q_tok[g], q_owed[g]);
        q_en_prev[g] = q_en[g];
      end
      shaper(p_en[p], p_en_prev[p], p_burst[p], p_rate[p], p == cp, cap_ls, p_tok[p], p_owed[p]);
      p_en_prev[p] = p_en[p];
      if (round_start[p]) begin
        n_round++;
        if (prev_round[p]) n_multi_round++;
      end
      prev_round[p] = round_start[p];
      // Port stage: the decision takes a credit, loads the busy window, moves the pointer
      // (the decision's pointer wins over a round start).
      credits[p] = credits[p] + (cret[p] ? 1 : 0) - ((p == gp) ? 1 : 0);
      if (p == gp) begin
        busy[p] = SPEC_BUSY;
        last_dwrr[p] = ch_dwrr[p];
        if (ch_dwrr[p]) ptr[p] = ch_q[p];
        else if (round_start[p]) ptr[p] = (ptr[p] + 1) % QPP;
      end else begin
        if (busy[p] > 0) busy[p]--;
        if (round_start[p]) ptr[p] = (ptr[p] + 1) % QPP;
      end
      ch_has[p]  = nx_has[p];
      ch_q[p]    = nx_q[p];
      ch_dwrr[p] = nx_dwrr[p];
    end
    // Charge capture of this cycle's response: pkt.len + overhead for the shapers, pkt.len
    // for the deficit, with the overhead of this cycle.
    cap_vld = rsp.vld;
    if (rsp.vld) begin
      cap_port = int'(rsp.port);
      cap_q = int'(rsp.queue);
      cap_ld = longint'(rsp.pkt.len);
      cap_ls = longint'(rsp.pkt.len) + p_ovh[cap_port];
    end
  endfunction

  // Table access write of a valid entry (section Tables): every field of the entry.
  function void write_queue(int g, logic [127:0] d);
    q_dwrr[g] = d[0];
    q_en[g] = d[1];
    q_w[g] = int'(d[15:8]);
    q_rate[g] = longint'(d[32+:SPEC_RATE_W]);
    q_burst[g] = longint'(d[64+:SPEC_BURST_W]);
  endfunction

  function void write_port(int p, logic [127:0] d);
    p_en[p] = d[0];
    p_qs[p] = int'(d[10:8]);
    p_ovh[p] = int'(d[21:16]);
    p_rate[p] = longint'(d[32+:SPEC_RATE_W]);
    p_burst[p] = longint'(d[64+:SPEC_BURST_W]);
  endfunction

  function logic [127:0] read_queue(int g);
    logic [127:0] d;
    d = '0;
    d[0] = q_dwrr[g];
    d[1] = q_en[g];
    d[15:8] = 8'(q_w[g]);
    d[32+:20] = 20'(q_rate[g]);
    d[64+:20] = 20'(q_burst[g]);
    return d;
  endfunction

  function logic [127:0] read_port(int p);
    logic [127:0] d;
    d = '0;
    d[0] = p_en[p];
    d[10:8] = 3'(p_qs[p]);
    d[21:16] = 6'(p_ovh[p]);
    d[32+:20] = 20'(p_rate[p]);
    d[64+:20] = 20'(p_burst[p]);
    return d;
  endfunction

  // State snapshot of the evaluated cycle; mask: the bits the chapter defines in this state.
  function void read_qstate(int g, output logic [127:0] d, output logic [127:0] mask);
    int p;
    p = g / QPP;
    d = '0;
    mask = '1;
    d[31:0] = 32'(q_tok[g]);
    d[63:32] = 32'(q_def[g]);
    d[64] = avail[g];
    d[65] = qopen[g];
    d[66] = pos[g];
    d[67] = ch_has[p] && (ch_q[p] == g % QPP);
    d[68] = q_owed[g];
    // owed is defined for a shaper that is on (a charge of a shaper that is off is not a
    // refill owed by the rule of section Shaper).
    if (!q_en[g] || !q_en_prev[g]) mask[68] = 1'b0;
  endfunction

  function void read_pstate(int p, output logic [127:0] d, output logic [127:0] mask);
    d = '0;
    mask = '1;
    d[31:0] = 32'(p_tok[p]);
    d[35:32] = 4'(credits[p]);
    d[36] = paused[p];
    d[37] = ch_has[p];
    d[38] = ready[p];
    d[39] = (busy[p] > 0);
    d[40] = popen[p];
    d[43:41] = 3'(ptr[p]);
    d[46:44] = 3'(ch_q[p]);
    d[47] = ch_dwrr[p];
    d[48] = p_owed[p];
    if (!ch_has[p]) mask[47:44] = '0;  // the choice's queue and group exist with a choice
    if (!p_en[p] || !p_en_prev[p]) mask[48] = 1'b0;
  endfunction
endclass : ita_sch_model
