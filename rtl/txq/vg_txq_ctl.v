// vg_txq_ctl: TX queue manager control and status (clk_core, the TXQ_CORE gated clock).
//
// Function: the registered maximum frame length without FCS (pwr_max_len - 4), the TX space
// status per class (vg_txq_space, to the host side), the register window (vg_txq_regs), the
// interrupt events (TX_CT_UNDERRUN, TX_DROP), the statistics event record (vg_txq_st), the run
// masks of the context valids and the register ack, and the core idle flag: the host FIFO
// shows no beat, every block of the unit is idle, no grant, underrun drop, merge pulse or
// register access arrives and no event or record is pending, for CORE_QUIET cycles in a row (TX
// queue page, "Clock gating").
// Latency: max_pay one edge after pwr_max_len; interrupt events one edge after their cause;
// register answers one cycle after the request; txq_core_idle registered.
// Handshakes: rb_req one cycle, answered in the next (rb_ack masked with pwr_run).
module vg_txq_ctl #(
  parameter NC         = 8,
  parameter NP         = 256,
  parameter PW         = 8,
  parameter PAGE_BYTES = 256
) (
  // Clock and resets: register reset (configuration) and datapath reset
  input  wire                 clk,
  input  wire                 rst_n,
  input  wire                 dp_rst_n,
  // Power: run level of TXQ_CORE, core idle flag (registered)
  input  wire                 pwr_run,
  output wire                 txq_core_idle,
  // Core register bus
  input  wire                 rb_req,
  input  wire                 rb_wr,
  input  wire [         11:0] rb_addr,
  input  wire [         31:0] rb_wdata,
  input  wire                 rb_lock,
  output wire                 rb_ack,
  output wire [         31:0] rb_rdata,
  output wire                 rb_err,
  // Configuration: maximum length in, to the writer and the queue manager out
  input  wire [         13:0] pwr_max_len,
  output wire [         13:0] max_pay,
  output wire [       NC-1:0] ct_en,
  output wire [         13:0] ct_thresh,
  output wire [    NC*16-1:0] limit,
  // Status for the register window
  input  wire [         PW:0] free_count,
  input  wire [NC*(PW+1)-1:0] fill,
  // TX space status per class (registered, to the host-side synchronizer)
  output wire [       NC-1:0] tx_space,
  // Events: the writer's drops and truncations with the frame's class, a discarded frame
  // tail, the underruns of the two contexts (one-cycle)
  input  wire                 st_abort,
  input  wire                 st_oversize,
  input  wire                 st_limit,
  input  wire                 st_trunc,
  input  wire                 st_ct_abort,
  input  wire [          2:0] st_class,
  input  wire                 tail_ev,
  input  wire                 exp_drop,
  input  wire                 pre_drop,
  // a merge frame-start, return or link-failure end pulse this cycle (the core side is not
  // quiet; a link-failure end is not an underrun and is not counted here)
  input  wire                 mm_ev,
  // Interrupt events: [0] TX_CT_UNDERRUN, [1] TX_DROP
  output wire [          1:0] txq_irq_ev,
  // Statistics event record
  output wire                 txq_st_valid,
  output wire [         13:0] txq_st_len,
  output wire [          2:0] txq_st_class,
  output wire [         15:0] txq_st_flags,
  output wire [          7:0] txq_st_vec,
  // Idle terms of the blocks (ingress: host FIFO, writer, free list) and the grants from tsel
  input  wire                 in_idle,
  input  wire                 qm_idle,
  input  wire                 exp_idle,
  input  wire                 pre_idle,
  input  wire                 exp_grant,
  input  wire                 pre_grant,
  // Context word valids, before and after the run mask
  input  wire                 exp_valid,
  input  wire                 pre_valid,
  output wire                 txq_exp_valid,
  output wire                 txq_pre_valid
);

  // Quiet cycles in a row of the core side that raise txq_core_idle (the flag input is 1 in the
  // last of them): the occupancy counters, room flags, free count and cut-through admission
  // compare load at most two edges after the last cycle that is not quiet (TX queue page,
  // "Clock gating"). CQ_PRIOR quiet cycles come before the one that sets the flag.
  localparam [1:0] CORE_QUIET = 2'd3;
  localparam [1:0] CQ_PRIOR = CORE_QUIET - 2'd1;

  // Parameter checks: an unmet check instantiates a module that does not exist.
  generate
    if (NC < 2 || NC > 8) begin : g_check_nc
      vg_param_error_txq_ctl_nc u_param_error ();
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Maximum frame length
  // ------------------------------------------------------------------------------------------
  reg  [13:0] max_pay_q;
  wire [13:0] max_pay_next;

  // Largest frame without FCS: pwr_max_len - 4 (registered, a level).
  assign max_pay_next = (pwr_max_len > 14'd4) ? pwr_max_len - 14'd4 : 14'd0;

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      max_pay_q <= 14'd0;
    end else begin
      max_pay_q <= max_pay_next;
    end
  end

  assign max_pay = max_pay_q;

  // ------------------------------------------------------------------------------------------
  // TX space status: room for one more frame of the maximum length per class
  // ------------------------------------------------------------------------------------------
  vg_txq_space #(
    .NC        (NC),
    .PW        (PW),
    .PAGE_BYTES(PAGE_BYTES)
  ) u_space (
    .clk       (clk),
    .rst_n     (dp_rst_n),
    .max_pay   (max_pay_q),
    .limit     (limit),
    .fill      (fill),
    .free_count(free_count),
    .space     (tx_space)
  );

  // ------------------------------------------------------------------------------------------
  // Register window and interrupt events
  // ------------------------------------------------------------------------------------------
  reg  [1:0] irq_ev_q;
  wire [1:0] irq_ev_next;
  wire       rb_ack_w;
  wire       st_quiet;

  // [0] TX_CT_UNDERRUN, [1] TX_DROP (abort, oversize, limit drop, cut-through truncation).
  assign irq_ev_next = {st_abort || st_oversize || st_limit || st_trunc, exp_drop || pre_drop};

  vg_txq_regs #(
    .NC        (NC),
    .NP        (NP),
    .PW        (PW),
    .PAGE_BYTES(PAGE_BYTES)
  ) u_regs (
    .clk       (clk),
    .rst_n     (rst_n),
    .rb_req    (rb_req),
    .rb_wr     (rb_wr),
    .rb_addr   (rb_addr),
    .rb_wdata  (rb_wdata),
    .rb_lock   (rb_lock),
    .rb_ack    (rb_ack_w),
    .rb_rdata  (rb_rdata),
    .rb_err    (rb_err),
    .ct_en     (ct_en),
    .ct_thresh (ct_thresh),
    .limit     (limit),
    .free_count(free_count),
    .fill      (fill),
    .tx_space  (tx_space)
  );

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      irq_ev_q <= 2'b00;
    end else begin
      irq_ev_q <= irq_ev_next;
    end
  end

  assign txq_irq_ev = irq_ev_q & {2{pwr_run}};

  vg_txq_st u_st (
    .clk         (clk),
    .rst_n       (dp_rst_n),
    .ev_abort    (st_abort),
    .ev_ct_abort (st_ct_abort),
    .ev_oversize (st_oversize),
    .ev_limit    (st_limit),
    .ev_trunc    (st_trunc),
    .ev_class    (st_class),
    .ev_tail     (tail_ev),
    .ev_under_exp(exp_drop),
    .ev_under_pre(pre_drop),
    .txq_st_valid(txq_st_valid),
    .txq_st_len  (txq_st_len),
    .txq_st_class(txq_st_class),
    .txq_st_flags(txq_st_flags),
    .txq_st_vec  (txq_st_vec),
    .quiet       (st_quiet)
  );

  // ------------------------------------------------------------------------------------------
  // Power: run masks and the core idle flag (power page, "Clock gating"). TXQ_CORE is idle
  // when the host FIFO shows no beat, every block is idle (writer: no frame in progress, no
  // line or command pending; free list: spare loaded or nothing to load; queue manager: no
  // reload; contexts: no frame, no line stored or in flight, no page return), no grant, drop
  // or register access arrives and no event or record is pending, for CORE_QUIET cycles in a
  // row, so that every register that follows another (occupancy, room flags, free count,
  // cut-through admission, maximum length) has settled: the state kept while the clock stops
  // is a fixed point. Frames waiting in the queues for a grant do not keep the unit open.
  // ------------------------------------------------------------------------------------------
  reg  [1:0] cq_cnt_q;
  reg        core_idle_q;
  wire       core_quiet;
  wire       core_idle_next;

  assign txq_exp_valid  = exp_valid && pwr_run;
  assign txq_pre_valid  = pre_valid && pwr_run;
  assign rb_ack         = rb_ack_w && pwr_run;

  assign core_quiet     = in_idle && qm_idle && exp_idle && pre_idle &&
      st_quiet && !exp_grant && !pre_grant && !exp_drop && !pre_drop && !mm_ev && !rb_req &&
      !rb_ack_w && (irq_ev_q == 2'b00) && !tail_ev && !txq_st_valid && (max_pay_q == max_pay_next);
  assign core_idle_next = core_quiet && (cq_cnt_q == CQ_PRIOR);

  always @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      cq_cnt_q    <= 2'd0;
      core_idle_q <= 1'b0;
    end else begin
      core_idle_q <= core_idle_next;
      if (!core_quiet) begin
        cq_cnt_q <= 2'd0;
      end else if (cq_cnt_q != CQ_PRIOR) begin
        cq_cnt_q <= cq_cnt_q + 2'd1;
      end
    end
  end

  assign txq_core_idle = core_idle_q;

endmodule
