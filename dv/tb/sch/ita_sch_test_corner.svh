// ita_sch_test_corner: the corner case of the chapter (section "Corner case: enqueue and
// dequeue on a single-cell queue while its shaper runs out"), constructed exactly. Queue q,
// the highest strict-priority queue of its port, holds one packet of one cell (64 bytes); its
// shaper is on and full with burst 30 bytes (tokens T = 30 >= 0 and below the charged length
// 64), rate 410 units. The packet is enqueued in e, so the request is expected in e+3
// (decision d = e+2). Variants:
//   A: the second packet is enqueued in d+1, the cycle of the request;
//   B: the second packet is enqueued in d;
//   C: as A with the port shaper running out instead (queue shaper off);
//   D: as A with the queue below q backlogged, served while q waits (dispatcher slots freed
//      at once, so that credits do not hold q).
// Checked besides the model: the request in e+3 (A, B, C), tokens T - 64 bytes (negative) and
// the shaper closed in the state snapshot of d+5, and the second request exactly in x+2, x the
// first cycle whose registered tokens are >= 0 by the rule of section Shaper (owed refill of
// 2 x rate in d+5, then rate per cycle); in C (port shaper, read by the port stage) in x+1;
// in D within the busy window after x+2; the second packet is never lost.
class ita_sch_test_corner extends ita_sch_test_base;
  int           variant;
  int           port;
  int           gq;
  int           phase;
  longint       e;
  longint       d;
  longint       c2;
  ita_sch_ta_op rd;
  longint       n_low_served;

  localparam longint RATE = 410;
  localparam longint BURST = 30;
  localparam int LEN = 64;

  function new(ita_sch_env env);
    super.new("corner", env);
  endfunction

  function void on_cycle(longint c, deq_req_t req);
    bool_for_q(c, req);
  endfunction

  function void bool_for_q(longint c, deq_req_t req);
    bit hit;
    hit = req.vld && int'(req.port) == port && int'(req.port) * QPP + int'(req.queue) == gq;
    if (variant == 4 && req.vld && int'(req.port) == port && !hit && phase == 2 && d >= 0)
      n_low_served++;
    case (phase)
      1: begin
        e = c;
        env.qm.enq(gq, LEN);
        phase = 2;
        d = -1;
      end
      2: begin
        if (variant == 2 && c == e + 2) env.qm.enq(gq, LEN);
        if (hit && d < 0) begin
          d = c - 1;
          if (variant != 4 && c != e + 3)
            env.error($sformatf("corner %0d: first request in e+%0d, chapter: e+3", variant, c - e
                      ));
          if (variant != 2) env.qm.enq(gq, LEN);
        end else if (hit) begin
          c2 = c;
          phase = 3;
        end
        if (d >= 0 && c == d + 4) begin
          rd = new(TBL_SCH_STATE, (variant == 3) ? SPEC_STATE_PORT + port : gq, 1'b0, '0);
          env.ta_issue(rd);
        end
      end
      default: ;
    endcase
  endfunction

  task one(int v, int p);
    longint tok;
    longint x;
    int     q;
    variant = v;
    port = p;
    q = QPP - 1;
    gq = p * QPP + q;
    n_low_served = 0;
    if (v == 3) begin
      set_queue(gq, 1'b0, 1'b0, 1, 0, 0);
      set_port(p, 1'b1, 4, 0, RATE, BURST);
    end else begin
      set_port(p, 1'b0, 4, 0, 0, 0);
      set_queue(gq, 1'b0, 1'b1, 1, RATE, BURST);
    end
    // D: slots freed at once, so that credits do not hold q (the bound is the busy window).
    env.disp.fast = (v == 4);
    if (v == 4) begin
      env.fill[gq-1] = 2;
      env.len_kind[gq-1] = 2;
      env.len_fix[gq-1] = 64;
    end
    env.ticks(40);
    phase = 1;
    c2 = -1;
    rd = null;
    for (int k = 0; k < 4000 && phase != 3; k++) env.tick();
    require(phase == 3, $sformatf("corner %0d port %0d: the second packet was requested", v, p));
    // First cycle with registered tokens >= 0 after the charge: tokens of d+5 are T - L,
    // the update in d+5 adds the owed refill (2 x rate), then rate per cycle.
    tok = (BURST - LEN) <<< SPEC_FRAC;
    x   = d + 5;
    if (tok < 0) begin
      tok += 2 * RATE;
      x++;
      while (tok < 0) begin
        tok += RATE;
        x++;
      end
    end
    if (v == 4) begin
      require(c2 >= x + 2 && c2 <= x + 2 + SPEC_BUSY, $sformatf(
              "corner %0d: second request in x+%0d, chapter: x+2 to x+%0d", v, c2 - x, 2 + SPEC_BUSY
              ));
      require(n_low_served > 0, "corner: the queue below served while q waits");
    end else if (v == 3) begin
      // The port shaper is read by the port stage (rule 6): the decision in x, the request
      // in x+1.
      require(
          c2 == x + 1, $sformatf(
          "corner %0d port %0d: second request in d+%0d, chapter: d+%0d", v, p, c2 - d, x + 1 - d));
    end else begin
      // The queue shaper is read by the queue stage: the choice registered in x, the decision
      // in x+1, the request in x+2.
      require(
          c2 == x + 2, $sformatf(
          "corner %0d port %0d: second request in d+%0d, chapter: d+%0d", v, p, c2 - d, x + 2 - d));
    end
    if (rd == null || !rd.done) env.error("corner: no state read in d+5");
    else begin
      require(rd.got_data[31:0] == 32'((BURST - LEN) <<< SPEC_FRAC), $sformatf(
              "corner %0d: tokens in d+5 0x%08h, chapter: T - 64 bytes", v, rd.got_data[31:0]));
      require(rd.got_data[(v==3)?40 : 65] == 1'b0, "corner: shaper closed in d+5");
    end
    $write("corner: variant %0d port %0d: request d+1 = e+%0d, tokens in d+5 %0d/4096 bytes,", v,
           p, d + 1 - e, $signed(rd == null ? 32'd0 : rd.got_data[31:0]));
    $display(" second request d+%0d (x = d+%0d), queue below served %0d times", c2 - d, x - d,
             n_low_served);
    if (v == 4) env.fill[gq-1] = 0;
    env.ticks(200);
    if (v == 3) set_port(p, 1'b0, 4, 0, 0, 0);
    else set_queue(gq, 1'b0, 1'b0, 1, 0, 0);
    env.ticks(50);
    phase = 0;
  endtask

  task body();
    env.disp.fast = 1'b0;
    phase = 0;
    for (int v = 1; v <= 4; v++) one(v, 1);
    one(1, NP - 1);
    one(2, 0);
  endtask
endclass : ita_sch_test_corner
