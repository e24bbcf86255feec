// ita_sch_qm: the queue manager as the scheduler sees it (chapter "Queue manager" and the
// scheduler chapter's Interfaces): per queue a list of frame lengths, the occupancy register
// (enqueued and not yet dequeue-requested, updated the cycle after each enqueue and each
// request) and the dequeue response, QM_DEQ_LAT cycles after each request, with the length of
// the frame at the head of the list. The other fields of the response are random: the
// scheduler reads vld, port, queue and pkt.len only.
class ita_sch_qm;
  int cnt[TQ];  // occupancy driven in the current cycle
  int lens[TQ][$];
  deq_rsp_t pipe[$];
  longint pipe_due[$];
  longint n_enq;
  longint n_deq;
  longint n_empty_req;  // requests for a queue without a packet left
  int unsigned max_cnt;

  function new();
    max_cnt = 16383;
    flush();
  endfunction

  function void flush();
    for (int g = 0; g < TQ; g++) begin
      cnt[g] = 0;
      lens[g].delete();
    end
    pipe.delete();
    pipe_due.delete();
  endfunction

  // Response due in cycle c (or none).
  function deq_rsp_t rsp_at(longint c);
    deq_rsp_t r;
    r = '0;
    if (pipe.size() > 0 && pipe_due[0] == c) begin
      r = pipe.pop_front();
      void'(pipe_due.pop_front());
    end
    return r;
  endfunction

  // The request on o_deq_req in cycle c: the occupancy of c must hold it.
  function bit take_req(longint c, deq_req_t req, output int len);
    int g;
    deq_rsp_t r;
    len = 0;
    if (!req.vld) return 1'b1;
    g = int'(req.port) * QPP + int'(req.queue);
    if (int'(req.port) >= NP || int'(req.queue) >= QPP || cnt[g] == 0) begin
      n_empty_req++;
      return 1'b0;
    end
    len = lens[g].pop_front();
    cnt[g]--;
    n_deq++;
    for (int b = 0; b < $bits(r); b++) r[b] = 1'($urandom);
    r.vld = 1'b1;
    r.port = req.port;
    r.queue = req.queue;
    r.pkt.len = len_t'(len);
    pipe.push_back(r);
    pipe_due.push_back(c + SPEC_DEQ_LAT);
    return 1'b1;
  endfunction

  function void enq(int g, int len);
    lens[g].push_back(len);
    cnt[g]++;
    n_enq++;
  endfunction

  function int total();
    int s;
    s = 0;
    foreach (cnt[g]) s += cnt[g];
    return s;
  endfunction
endclass : ita_sch_qm
