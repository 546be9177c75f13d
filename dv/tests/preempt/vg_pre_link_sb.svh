// Line scoreboard of the link-failure tests (vg_pre_test_link, vg_pre_test_link_disc): the
// environment's line scoreboard, which also takes the preemptable frames that a link failure
// ended (TX MAC merge page, "Link failure": a frame suspended when the link fails is ended by
// one more word sent as a continuation with /E/). The mPacket checker passes such a frame on
// with a line error, its octets being the fragments sent before the failure and the aborting
// word. While the test allows it (abort_ok: from a failure until shortly after the link is
// back), a frame with a line error whose octets are the first octets of the oldest outstanding
// frame of a preemptable class (pre_map, default classes 0 to 3), and shorter than it, is taken
// as that frame ended: it is removed from the expected frames and counted (n_aborted); it is
// never passed to the host RX prediction. Every other frame goes to the ordinary check. With
// keep_order, every frame that ends on the line is queued in line order in order_q: the
// expected frame that matched, or, for a frame ended so, its expected frame with line_err set
// and the octets seen on the line in ended_octets.
class vg_pre_link_sb extends vg_scoreboard;
  bit       abort_ok = 1'b0;
  int       n_aborted = 0;
  bit [7:0] pre_map = 8'h0f;
  bit       keep_order = 1'b0;
  vg_frame  order_q[$];
  int       ended_octets[$];

  function new(string name);
    super.new(name);
  endfunction

  virtual function vg_frame check(vg_frame a);
    vg_frame m;
    if (abort_ok && a.line_err)
      for (int c = 0; c < 8; c++) begin
        vg_frame e;
        bit      same;
        if (!pre_map[c] || exp_q[c].size() == 0) continue;
        e = exp_q[c][0];
        same = (e.data.size() > a.data.size());
        for (int k = 0; k < a.data.size() && same; k++) same = (e.data[k] == a.data[k]);
        if (!same) continue;
        $display("INFO  %s: class %0d frame %0d (%0d octets) ended on the line after %0d octets with the aborting word: %s",
                 name, c, e.id, e.data.size(), a.data.size(), a.line_err_msg);
        void'(exp_q[c].pop_front());
        n_aborted++;
        if (keep_order) begin
          e.line_err = 1'b1;
          order_q.push_back(e);
          ended_octets.push_back(a.data.size());
        end
        return null;
      end
    m = super.check(a);
    if (keep_order && m != null) order_q.push_back(m);
    return m;
  endfunction
endclass
