// ita_core_word: one core word as the testbench sees it: its bytes, which of them belong to
// a frame (the others are don't care), and its control record.
class ita_core_word;
  byte unsigned b[MAX_CORE_B];  // byte i of the word
  bit in_frame[MAX_CORE_B];  // byte i belongs to a frame
  core_ctl_t ctl;
  longint t;  // cycle at which it moved
  longint t_offer;  // first cycle it was offered (driver and monitor)

  function new();
    ctl = '0;
    t = 0;
    t_offer = 0;
    foreach (b[i]) begin
      b[i] = 8'($urandom);  // bytes outside every frame carry garbage
      in_frame[i] = 0;
    end
  endfunction

  function logic [8*MAX_CORE_B-1:0] vec();
    logic [8*MAX_CORE_B-1:0] v;
    foreach (b[i]) v[8*i+:8] = b[i];
    return v;
  endfunction

  function void from_vec(logic [8*MAX_CORE_B-1:0] v);
    foreach (b[i]) b[i] = v[8*i+:8];
  endfunction

  // Compare an observed word with this one: control exactly, data on the frame bytes.
  function bit compare(ita_core_word g, int unsigned nbytes, output string msg);
    msg = "";
    if (g.ctl !== ctl) msg = $sformatf(" ctl=%h/exp %h", g.ctl, ctl);
    for (int unsigned i = 0; i < nbytes; i++) begin
      if (in_frame[i] && g.b[i] !== b[i]) begin
        msg = {msg, $sformatf(" byte %0d=%02h/exp %02h", i, g.b[i], b[i])};
        break;
      end
    end
    return msg == "";
  endfunction
endclass : ita_core_word
