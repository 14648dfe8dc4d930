// Session control event arbiter: segments, commits, commands and timer expiries into one issue slot.
module sptr_oe_ctl_arb #(
    parameter SESS_AW = 4,
    parameter RBUF_AW = 10
) (
    input wire clk,
    input wire rst_n,

    input wire [(16<<SESS_AW)-1:0] csr_rcv_wnd,

    input wire               seg_valid,
    input wire [        3:0] seg_sess,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [        7:0] seg_flags,  // PSH and URG change nothing
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [       31:0] seg_seq,
    input wire [       31:0] seg_ack,
    input wire [       15:0] seg_wnd,
    input wire [       10:0] seg_len,
    input wire [       15:0] seg_mss,
    input wire               seg_kept,
    input wire [RBUF_AW+3:0] seg_data,
    input wire [RBUF_AW-1:0] seg_end,

    input wire        frm_sent,
    input wire [ 3:0] frm_sent_sess,
    input wire [ 1:0] frm_sent_cls,
    input wire [ 2:0] frm_sent_kind,
    input wire [31:0] frm_sent_ack,
    input wire [31:0] frm_sent_end,

    input  wire       cmd_valid,
    input  wire [3:0] cmd_sess,
    input  wire [1:0] cmd_code,
    output wire       cmd_ready,

    input  wire               tmr_valid,
    input  wire [SESS_AW-1:0] tmr_sess,
    input  wire [        3:0] tmr_gen,
    output wire               tmr_ready,

    input  wire               prst_valid,  // parity reset pending
    input  wire [SESS_AW-1:0] prst_sess,
    output wire               prst_ready,

    input wire               busy_valid,  // event in stage 2
    input wire [SESS_AW-1:0] busy_sess,

    output wire               arb_valid,
    output reg  [        2:0] arb_kind,
    output reg  [SESS_AW-1:0] arb_sess,
    output wire               arb_syn,
    output wire               arb_rst,
    output wire               arb_ackf,
    output wire               arb_fin,
    output wire [       31:0] arb_seq,
    output wire [       31:0] arb_seq_end,
    output wire [       31:0] arb_seq_next,
    output wire [       31:0] arb_seq_fin,
    output wire [       31:0] arb_seq_wnd,
    output reg  [       31:0] arb_ack,
    output wire [       15:0] arb_wnd,
    output wire [       10:0] arb_len,
    output wire [       15:0] arb_mss,
    output wire               arb_kept,
    output wire [RBUF_AW+3:0] arb_data,
    output wire [RBUF_AW-1:0] arb_end,
    output wire [        1:0] arb_cls,
    output wire [        2:0] arb_ctl_kind,
    output wire [       31:0] arb_sent_end,
    output wire [        3:0] arb_gen,
    output wire [        1:0] arb_code
);

  `include "sptr_oe_defs.vh"
  `include "sptr_oe_ctl_rec.vh"

  localparam NS = 1 << SESS_AW;

  // SEGMENT STAGE
  // A segment is registered before it issues, so the arbiter sees it one cycle ahead and keeps
  // that cycle free of other events of its session. The sums for the sequence checks are formed
  // here, where the inputs come straight from flops.
  wire [SESS_AW-1:0] seg_sess_low;
  reg                sq_valid;
  reg  [SESS_AW-1:0] sq_sess;
  reg                sq_syn;
  reg                sq_rst;
  reg                sq_ackf;
  reg                sq_fin;
  reg  [       31:0] sq_seq;
  reg  [       31:0] sq_seq_end;
  reg  [       31:0] sq_seq_next;
  reg  [       31:0] sq_seq_fin;
  reg  [       15:0] sq_rcv_wnd;
  reg  [       31:0] sq_ack;
  reg  [       15:0] sq_wnd;
  reg  [       10:0] sq_len;
  reg  [       15:0] sq_mss;
  reg                sq_kept;
  reg  [RBUF_AW+3:0] sq_data;
  reg  [RBUF_AW-1:0] sq_end;

  wire [       15:0] rcv_wnd_arr  [0:NS-1];

  assign seg_sess_low = seg_sess[SESS_AW-1:0];

  genvar sess_index;
  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_wnd
      assign rcv_wnd_arr[sess_index] = csr_rcv_wnd[16*sess_index+:16];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid <= 1'b0;
    end else begin
      sq_valid <= seg_valid;
    end
  end

  always @(posedge clk) begin
    if (seg_valid) begin
      sq_sess     <= seg_sess_low;
      sq_syn      <= seg_flags[OE_TCP_SYN];
      sq_rst      <= seg_flags[OE_TCP_RST];
      sq_ackf     <= seg_flags[OE_TCP_ACK];
      sq_fin      <= seg_flags[OE_TCP_FIN];
      sq_seq      <= seg_seq;
      sq_seq_end  <= seg_seq + {21'd0, seg_len};
      sq_seq_next <= seg_seq + 32'd1;
      sq_seq_fin  <= seg_seq + {21'd0, seg_len} + 32'd1;
      sq_rcv_wnd  <= rcv_wnd_arr[seg_sess_low];
      sq_ack      <= seg_ack;
      sq_wnd      <= seg_wnd;
      sq_len      <= seg_len;
      sq_mss      <= seg_mss;
      sq_kept     <= seg_kept;
      sq_data     <= seg_data;
      sq_end      <= seg_end;
    end
  end

  // COMMIT HOLD
  // Commits are at least one minimum frame apart and wait at most a few cycles, so one entry is
  // enough.
  reg                hold_q;
  reg  [SESS_AW-1:0] hold_sess;
  reg  [        1:0] hold_cls;
  reg  [        2:0] hold_kind;
  reg  [       31:0] hold_ack;
  reg  [       31:0] hold_end;
  wire               hold_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else if (frm_sent) begin
      hold_q <= 1'b1;
    end else if (hold_go) begin
      hold_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (frm_sent) begin
      hold_sess <= frm_sent_sess[SESS_AW-1:0];
      hold_cls  <= frm_sent_cls;
      hold_kind <= frm_sent_kind;
      hold_ack  <= frm_sent_ack;
      hold_end  <= frm_sent_end;
    end
  end

  // PRIORITY
  // A session is blocked while it has an event in stage 2 and while its segment waits in the
  // segment stage for the next cycle.
  wire blocked_hold;
  wire blocked_cmd;
  wire blocked_tmr;
  wire blocked_prst;
  wire cmd_go;
  wire tmr_go;
  wire prst_go;

  assign blocked_hold = (busy_valid && busy_sess == hold_sess) ||
      (seg_valid && seg_sess_low == hold_sess);
  assign blocked_cmd = (busy_valid && busy_sess == cmd_sess[SESS_AW-1:0]) ||
      (seg_valid && seg_sess_low == cmd_sess[SESS_AW-1:0]);
  assign blocked_tmr = (busy_valid && busy_sess == tmr_sess) ||
      (seg_valid && seg_sess_low == tmr_sess);
  assign blocked_prst = (busy_valid && busy_sess == prst_sess) ||
      (seg_valid && seg_sess_low == prst_sess);

  // Expiries go ahead of commands so that a scan offer waits only behind segments and commits.
  assign hold_go = hold_q && !sq_valid && !blocked_hold;
  assign tmr_go = tmr_valid && !sq_valid && !hold_go && !blocked_tmr;
  assign prst_go = prst_valid && !sq_valid && !hold_go && !tmr_go && !blocked_prst;
  assign cmd_go = cmd_valid && !sq_valid && !hold_go && !tmr_go && !prst_go && !blocked_cmd;

  assign cmd_ready = cmd_go;
  assign tmr_ready = tmr_go;
  assign prst_ready = prst_go;

  // ISSUE
  assign arb_valid = sq_valid || hold_go || cmd_go || tmr_go || prst_go;

  always @(*) begin
    if (sq_valid) begin
      arb_kind = OE_EK_SEGMENT;
      arb_sess = sq_sess;
      arb_ack  = sq_ack;
    end else if (hold_go) begin
      arb_kind = OE_EK_SENT;
      arb_sess = hold_sess;
      arb_ack  = hold_ack;
    end else if (tmr_go) begin
      arb_kind = OE_EK_TIMER;
      arb_sess = tmr_sess;
      arb_ack  = sq_ack;
    end else if (prst_go) begin
      arb_kind = OE_EK_COMMAND;
      arb_sess = prst_sess;
      arb_ack  = sq_ack;
    end else begin
      arb_kind = OE_EK_COMMAND;
      arb_sess = cmd_sess[SESS_AW-1:0];
      arb_ack  = sq_ack;
    end
  end

  assign arb_syn = sq_syn;
  assign arb_rst = sq_rst;
  assign arb_ackf = sq_ackf;
  assign arb_fin = sq_fin;
  assign arb_seq = sq_seq;
  assign arb_seq_end = sq_seq_end;
  assign arb_seq_next = sq_seq_next;
  assign arb_seq_fin = sq_seq_fin;
  assign arb_seq_wnd = sq_seq - {16'd0, sq_rcv_wnd};
  assign arb_wnd = sq_wnd;
  assign arb_len = sq_len;
  assign arb_mss = sq_mss;
  assign arb_kept = sq_kept;
  assign arb_data = sq_data;
  assign arb_end = sq_end;
  assign arb_cls = hold_cls;
  assign arb_ctl_kind = hold_kind;
  assign arb_sent_end = hold_end;
  assign arb_gen = tmr_gen;
  assign arb_code = prst_go ? CR_CMD_PARITY : cmd_code;

endmodule
