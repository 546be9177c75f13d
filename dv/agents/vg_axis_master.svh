// AXI4-Stream master driver (host TX): takes frames from its mailbox and drives them as beats of
// bytes_per_beat octets, TKEEP contiguous from bit 0 on the last beat, TDEST on every beat,
// TUSER = {abort, tsid, tscmd} (abort from the frame's abort_beat on). gap_pct is the chance of
// an idle cycle before each beat; 0 drives back-to-back frames with no gap. Drives after the
// rising edge and sees a transfer at the next edge with TVALID and TREADY high. stop ends the
// frame being driven at the next clock edge, a beat waiting on TREADY included (a host whose own
// reset is asserted); with hold_on_stop set, stop ends it at the next beat boundary instead: a
// beat already presented stays, stable, until it transfers (AXI4-Stream), and no beat is
// presented after stop.
class vg_axis_master;
  string             name;
  virtual vg_axis_if vif;
  int                bytes_per_beat = 16;
  int                gap_pct = 0;
  mailbox #(vg_frame) req = new();
  int                frames_sent = 0;
  longint            beats_sent = 0;
  longint            stall_cycles = 0;
  bit                busy = 1'b0;
  bit                stop = 1'b0;
  bit                hold_on_stop = 1'b0;

  function new(string name, virtual vg_axis_if vif, int bytes_per_beat);
    this.name = name;
    this.vif = vif;
    this.bytes_per_beat = bytes_per_beat;
  endfunction

  function void reset_outputs();
    vif.tvalid <= 1'b0;
    vif.tlast <= 1'b0;
    vif.tdata <= '0;
    vif.tkeep <= '0;
    vif.tdest <= '0;
    vif.tuser <= '0;
  endfunction

  task run();
    vg_frame f;
    vif.tvalid = 1'b0;
    reset_outputs();
    forever begin
      req.get(f);
      busy = 1'b1;
      drive_frame(f);
      if (req.num() == 0) reset_outputs();
      busy = 1'b0;
    end
  endtask

  task drive_frame(vg_frame f);
    int n = f.data.size();
    int nbeats = (n + bytes_per_beat - 1) / bytes_per_beat;
    for (int b = 0; b < nbeats; b++) begin
      logic [127:0] d = '0;
      logic [15:0]  k = '0;
      int           base = b * bytes_per_beat;
      if (stop) return;
      while (gap_pct > 0 && $urandom_range(99) < gap_pct) begin
        vif.tvalid <= 1'b0;
        @(posedge vif.clk);
      end
      if (stop && hold_on_stop) begin
        vif.tvalid <= 1'b0;
        return;
      end
      for (int i = 0; i < bytes_per_beat; i++) begin
        if (base + i < n) begin
          d[8*i+:8] = f.data[base+i];
          k[i] = 1'b1;
        end else begin
          d[8*i+:8] = 8'($urandom);  // not-kept lanes carry junk
        end
      end
      vif.tdata <= d;
      vif.tkeep <= k;
      vif.tlast <= (b == nbeats - 1);
      vif.tdest <= f.tx_class;
      vif.tuser <= {85'b0, (f.abort && f.abort_beat >= 0 && b >= f.abort_beat), f.tsid, f.tscmd};
      vif.tvalid <= 1'b1;
      if (b == 0) f.t_start = $realtime;
      do begin
        @(posedge vif.clk);
        if (!vif.tready) stall_cycles++;
      end while (!(vif.tready === 1'b1) && !(stop && !hold_on_stop));
      beats_sent++;
    end
    f.t_end = $realtime;
    frames_sent++;
  endtask
endclass
