// esk_file_cand: one candidate state of an interrupt file in an open order (esk_file_orders):
// the file's state with the sets certainly applied, and the handles of its sets still open.
class esk_file_cand;

  esk_imsic_file_model st;
  int unsigned         open[$];  // handles of the sets not applied in st yet

  function new(esk_imsic_file_model st_in);
    st = st_in;
  endfunction

  function esk_file_cand copy();
    esk_file_cand c;
    c      = new(st.clone());
    c.open = open;
    return c;
  endfunction

  function bit has(int unsigned h);
    foreach (open[k]) if (open[k] == h) return 1'b1;
    return 1'b0;
  endfunction

  function void drop(int unsigned h);
    for (int k = open.size() - 1; k >= 0; k--) begin
      if (open[k] == h) open.delete(k);
    end
  endfunction

  function bit same(esk_file_cand o);
    if (open.size() != o.open.size()) return 1'b0;
    foreach (open[k]) if (!o.has(open[k])) return 1'b0;
    return st.same(o.st);
  endfunction

endclass
