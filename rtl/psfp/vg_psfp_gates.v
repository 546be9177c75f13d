// vg_psfp_gates: stream gates of per-stream filtering and policing (first version).
//
// Function: answers the gate queries and charges of vg_psfp (doc/uarch/psfp.rst, "Stream gate
// interface") and the register sub-window 0x800..0xFFF of the psfp window. In this version
// every gate is open with a null IPV, every charge fits, no gate closes and the sub-window
// answers every access with zero read data and no error.
// Latency: ga_* and gc_ok* GATE_LAT (1 or 2) cycles after gq_valid and gc_valid; gt_rb_ack one
// cycle after rb_req; gt_idle registered.
// Handshakes: none (fixed latency); the register bus is one access at a time.
module vg_psfp_gates #(
  parameter integer GATES       = 8,
  parameter integer GCL_ENTRIES = 16,
  parameter integer GATE_LAT    = 2
) (
  // Clocks and reset: gated core clock of RXCLS_CORE, free-running core clock, datapath reset
  input  wire        clk,
  input  wire        clk_aon,
  input  wire        rst_n,
  // PTP time bus from tsu
  input  wire [47:0] tsu_time_sec,
  input  wire [29:0] tsu_time_ns,
  input  wire        tsu_time_step,
  // Gate query (start decision) and answer
  input  wire        gq_valid,
  input  wire [ 2:0] gq_gate,
  output wire        ga_valid,
  output wire        ga_open,
  output wire        ga_ipv_valid,
  output wire [ 2:0] ga_ipv,
  output wire [ 7:0] ga_intv,
  // Octet charge (end decision) and answer
  input  wire        gc_valid,
  input  wire [ 2:0] gc_gate,
  input  wire [ 7:0] gc_intv,
  input  wire [13:0] gc_len,
  output wire        gc_ok_valid,
  output wire        gc_ok,
  // Core register bus, sub-window 0x800..0xFFF (rb_addr[11] set)
  input  wire        rb_req,
  input  wire        rb_wr,
  input  wire [11:0] rb_addr,
  input  wire [31:0] rb_wdata,
  input  wire        rb_lock,
  output reg         gt_rb_ack,
  output wire [31:0] gt_rb_rdata,
  output wire        gt_rb_err,
  // Interrupt event (psf_irq_ev[1]), idle flag and wake term (RXCLS_CORE)
  output wire        gt_irq_closed,
  output reg         gt_idle,
  output wire        gt_wake
);

  generate
    if (GATES < 1 || GATES > 8) begin : g_check_gates
      vg_param_error_psfp_gates_gates u_param_error ();
    end
    if (GCL_ENTRIES < 2 || GCL_ENTRIES > 16) begin : g_check_entries
      vg_param_error_psfp_gates_gcl_entries u_param_error ();
    end
    if (GATE_LAT < 1 || GATE_LAT > 2) begin : g_check_lat
      vg_param_error_psfp_gates_gate_lat u_param_error ();
    end
  endgenerate

  // Answer delay lines: GATE_LAT stages of the query and charge strobes.
  reg [1:0] gq_dly_q;
  reg [1:0] gc_dly_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gq_dly_q  <= 2'b00;
      gc_dly_q  <= 2'b00;
      gt_rb_ack <= 1'b0;
      gt_idle   <= 1'b0;
    end else begin
      gt_idle   <= !gq_valid && !gc_valid && !rb_req && (gq_dly_q == 2'b00) && (gc_dly_q == 2'b00);
      gq_dly_q  <= {gq_dly_q[0], gq_valid};
      gc_dly_q  <= {gc_dly_q[0], gc_valid};
      gt_rb_ack <= rb_req;
    end
  end

  assign ga_valid      = gq_dly_q[GATE_LAT-1];
  assign ga_open       = 1'b1;
  assign ga_ipv_valid  = 1'b0;
  assign ga_ipv        = 3'd0;
  assign ga_intv       = 8'd0;
  assign gc_ok_valid   = gc_dly_q[GATE_LAT-1];
  assign gc_ok         = 1'b1;
  assign gt_rb_rdata   = 32'd0;
  assign gt_rb_err     = 1'b0;
  assign gt_irq_closed = 1'b0;
  assign gt_wake       = 1'b0;

  wire unused_w = &{1'b0, clk_aon, tsu_time_sec, tsu_time_ns, tsu_time_step, gq_gate, gc_gate,
                    gc_intv, gc_len, rb_wr, rb_addr, rb_wdata, rb_lock};

endmodule
