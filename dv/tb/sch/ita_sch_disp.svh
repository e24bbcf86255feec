// ita_sch_disp: the dispatcher as the scheduler sees it: two descriptor slots per port
// (chapter "Egress scheduler", Pause, credits). A dequeued frame takes a slot when its
// response arrives; the port's transmitter loads the slot's descriptor, frees the slot (one
// credit-return pulse, a register: the cycle after) and sends the frame at 25 Gb/s (5 bytes
// per cycle, 20 bytes of preamble and gap added). stall[p] stops a port's transmitter
// (its MAC takes no beats): it loads nothing and returns no credit. fast mode frees a slot
// ret_delay cycles after the response (no line-rate limit).
class ita_sch_disp;
  int used[NP];  // slots holding a descriptor
  int fifo[NP][$];  // lengths of the descriptors waiting, in order
  longint tx_until[NP];  // the transmitter is busy until this cycle
  bit stall[NP];
  bit fast;
  int ret_delay;
  int jitter;  // random extra cycles before a slot is loaded
  longint ret_due[NP][$];
  longint n_over;  // responses that found no free slot
  longint n_ret;

  function new();
    fast = 1'b0;
    ret_delay = 1;
    jitter = 0;
    flush();
  endfunction

  function void flush();
    for (int p = 0; p < NP; p++) begin
      used[p] = 0;
      fifo[p].delete();
      tx_until[p] = 0;
      stall[p] = 1'b0;
      ret_due[p].delete();
    end
  endfunction

  function void on_rsp(longint c, deq_rsp_t r);
    int p;
    if (!r.vld) return;
    p = int'(r.port);
    if (used[p] >= SPEC_SLOTS) n_over++;
    used[p]++;
    fifo[p].push_back(int'(r.pkt.len));
  endfunction

  // Credit returns of cycle c.
  function void step(longint c, ref bit cret[NP]);
    for (int p = 0; p < NP; p++) begin
      cret[p] = 1'b0;
      if (!stall[p] && fifo[p].size() > 0 && c >= tx_until[p] && (jitter == 0 || $urandom_range(
              0, jitter
          ) == 0)) begin
        int len;
        len = fifo[p].pop_front();
        tx_until[p] = fast ? c : c + (len + 20 + 4) / 5;
        ret_due[p].push_back(c + (fast ? ret_delay : 1));
      end
      if (ret_due[p].size() > 0 && ret_due[p][0] <= c) begin
        void'(ret_due[p].pop_front());
        cret[p] = 1'b1;
        used[p]--;
        n_ret++;
      end
    end
  endfunction
endclass : ita_sch_disp
