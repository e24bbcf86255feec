// ita_ped_buf: a frame as the buffer manager model holds it: its bytes and its cell chain,
// shared by every copy of a multicast frame (copies left counts the walks still to come).
class ita_ped_buf;
  int unsigned  id;
  int unsigned  len;
  byte unsigned data        [];
  cell_ptr_t    cells       [$ ];
  bit           mcast;
  int unsigned  copies_left;

  function new(int unsigned id, int unsigned len);
    this.id  = id;
    this.len = len;
    data     = new[len];
    foreach (data[i]) data[i] = 8'($urandom);
  endfunction

  function int unsigned ncells();
    return (len + CELL_B - 1) / CELL_B;
  endfunction
endclass : ita_ped_buf
