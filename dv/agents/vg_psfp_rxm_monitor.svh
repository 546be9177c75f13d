// Monitor of the RX MAC word stream for the stream filtering tests (probe vg_psfp_probe_if):
// rebuilds each frame per MAC context (express, preemptable) from rxm_* (octet 0 in bits 7:0,
// rxm_nbytes valid octets per word) and records the clk_core cycle and PTP time (ns) of its
// first word, its word 1 (octets 8..15, the start decision's word) and its last word. A frame
// is handed on (mailbox out) lag cycles after its last word, with the PTP time of every cycle
// from its first word to then, so that the test can take the decision times the unit page
// defines (a fixed number of cycles after a word). Register writes to the psfp window are
// kept with their cycle and PTP time (writes[]), for the commit times of table entries; while
// keep_reads is set, register reads of the window too (reads[], the test empties it), for the
// time at which a status read sampled the unit.
class vg_psfp_rxm_monitor;
  typedef struct {
    byte unsigned data[];
    bit           pmac;
    bit [15:0]    status;
    longint       cyc_sof;
    longint       cyc_w1;
    longint       cyc_eof;
    longint       t_sof;
    longint       t_w1;
    longint       t_eof;
    int           seq;
  } rx_t;

  typedef struct {
    longint    cyc;
    longint    t;
    bit [11:0] addr;
    bit [31:0] data;
  } wr_t;

  string name;
  virtual vg_psfp_probe_if vif;
  int lag = 24;
  mailbox #(rx_t) out = new();
  longint cyc = 0;
  longint t_of_cyc[longint];  // PTP time by cycle, kept for the frames in flight
  wr_t writes[$];
  wr_t reads[$];
  bit keep_reads = 1'b0;
  int frames = 0;
  bit stopped = 1'b0;  // while set (a reset of the datapath) words are ignored
  byte unsigned acc[2][$];
  bit in_frame[2];
  rx_t cur[2];
  rx_t done_q[$];

  function new(string name, virtual vg_psfp_probe_if vif);
    this.name = name;
    this.vif = vif;
    in_frame[0] = 1'b0;
    in_frame[1] = 1'b0;
  endfunction

  function longint now_ns();
    return longint'(vif.sec) * 1_000_000_000 + longint'(vif.ns);
  endfunction

  // PTP time of cycle c (ns); -1 if not kept.
  function longint time_at(longint c);
    return t_of_cyc.exists(c) ? t_of_cyc[c] : -1;
  endfunction

  // The frame's time k cycles after one of its cycles (c), as the tests ask for it.
  function longint time_after(longint c, int k);
    return time_at(c + k);
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      cyc++;
      t_of_cyc[cyc] = now_ns();
      if (vif.rb_req === 1'b1 && vif.rb_wr === 1'b1) begin
        wr_t w;
        w.cyc = cyc;
        w.t = t_of_cyc[cyc];
        w.addr = vif.rb_addr;
        w.data = vif.rb_wdata;
        writes.push_back(w);
      end
      if (keep_reads && vif.rb_req === 1'b1 && vif.rb_wr === 1'b0) begin
        wr_t r;
        r.cyc = cyc;
        r.t = t_of_cyc[cyc];
        r.addr = vif.rb_addr;
        r.data = 32'h0;
        reads.push_back(r);
      end
      if (stopped) begin
        in_frame[0] = 1'b0;
        in_frame[1] = 1'b0;
      end else if (vif.rxm_valid === 1'b1) word();
      while (done_q.size() > 0 && done_q[0].cyc_eof + lag <= cyc) begin
        rx_t f = done_q.pop_front();
        out.put(f);
      end
      // Times of cycles no frame in flight can need any more.
      if (t_of_cyc.size() > 4096) begin
        longint keep = cyc - 2048;
        longint k;
        foreach (in_frame[m]) if (in_frame[m] && cur[m].cyc_sof < keep) keep = cur[m].cyc_sof;
        foreach (done_q[i]) if (done_q[i].cyc_sof < keep) keep = done_q[i].cyc_sof;
        while (t_of_cyc.first(k) && k < keep) t_of_cyc.delete(k);
      end
    end
  endtask

  function void word();
    int m = (vif.rxm_pmac === 1'b1) ? 1 : 0;
    int n = int'(vif.rxm_nbytes);
    if (n == 0 || n > 8) n = 8;
    if (vif.rxm_sof === 1'b1) begin
      acc[m].delete();
      in_frame[m] = 1'b1;
      cur[m].pmac = m[0];
      cur[m].cyc_sof = cyc;
      cur[m].t_sof = t_of_cyc[cyc];
      cur[m].cyc_w1 = -1;
      cur[m].t_w1 = -1;
    end
    if (!in_frame[m]) return;
    if (acc[m].size() == 8) begin
      cur[m].cyc_w1 = cyc;
      cur[m].t_w1 = t_of_cyc[cyc];
    end
    for (int i = 0; i < n; i++) acc[m].push_back(vif.rxm_data[8*i+:8]);
    if (vif.rxm_eof === 1'b1) begin
      rx_t f = cur[m];
      f.data = new[acc[m].size()];
      foreach (f.data[i]) f.data[i] = acc[m][i];
      f.status = vif.rxm_status;
      f.cyc_eof = cyc;
      f.t_eof = t_of_cyc[cyc];
      if (f.cyc_w1 < 0) begin
        f.cyc_w1 = cyc;
        f.t_w1 = f.t_eof;
      end
      f.seq = frames++;
      done_q.push_back(f);
      in_frame[m] = 1'b0;
    end
  endfunction
endclass
