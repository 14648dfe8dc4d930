// Assertions on the engine's register port, command handshake, event FIFO and configuration.
module sptr_oe_csr_checker #(
    parameter SESS_AW = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_axil_awvalid,
    input logic                       s_axil_awready,
    input logic                       s_axil_wvalid,
    input logic                       s_axil_wready,
    input logic [                1:0] s_axil_bresp,
    input logic                       s_axil_bvalid,
    input logic                       s_axil_bready,
    input logic                       s_axil_arvalid,
    input logic                       s_axil_arready,
    input logic [               31:0] s_axil_rdata,
    input logic [                1:0] s_axil_rresp,
    input logic                       s_axil_rvalid,
    input logic                       s_axil_rready,
    input logic                       irq,
    input logic                       irq_enable,
    input logic                       aw_command,
    input logic                       cmd_valid,
    input logic [                3:0] cmd_sess,
    input logic [                1:0] cmd_code,
    input logic                       cmd_ready,
    input logic [ (1<<SESS_AW)*4-1:0] ctl_state,
    input logic [   (1<<SESS_AW)-1:0] csr_send_en,
    input logic [(1<<SESS_AW)*48-1:0] csr_remote_mac,
    input logic [(1<<SESS_AW)*32-1:0] csr_remote_ip,
    input logic [(1<<SESS_AW)*16-1:0] csr_local_port,
    input logic [(1<<SESS_AW)*16-1:0] csr_remote_port,
    input logic [(1<<SESS_AW)*32-1:0] csr_iss,
    input logic [(1<<SESS_AW)*16-1:0] csr_rcv_wnd,
    input logic [(1<<SESS_AW)*16-1:0] csr_inflight,
    input logic                       ev_take_first,
    input logic                       ev_take_second,
    input logic                       ev_take_third,
    input logic                       ev_push_first,
    input logic                       ev_push_second,
    input logic                       ev_push_third,
    input logic                       up,
    input logic                       ev_drop,
    input logic                       ev_pop,
    input logic [                4:0] ev_count,
    input logic [                3:0] ev_wr_ptr,
    input logic [                3:0] ev_rd_ptr,
    input logic                       ev_lost,
    input logic                       sticky_clear
);

  `include "sptr_oe_defs.vh"

  localparam int NS = 1 << SESS_AW;
  localparam int EV_DEPTH = 16;

  // RESET
  // Ports are checked while reset is asserted too, from the second edge in reset, because
  // from a random start state the flops clear only at the first clock edge.
  a_not_ready_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !up |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_not_ready_in_reset :
  assert property (@(posedge clk)
      !rst_n |=> !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
          !s_axil_bvalid && !s_axil_rvalid && !cmd_valid && !irq);

  // REGISTER PORT
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + (s_axil_awvalid && s_axil_awready);
      w_count  <= w_count + (s_axil_wvalid && s_axil_wready);
      b_count  <= b_count + (s_axil_bvalid && s_axil_bready);
      ar_count <= ar_count + (s_axil_arvalid && s_axil_arready);
      r_count  <= r_count + (s_axil_rvalid && s_axil_rready);
    end
  end

  a_b_after_aw_and_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> aw_count > b_count && w_count > b_count);

  a_one_write_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_count - b_count <= 1 && w_count - b_count <= 1);

  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_count > r_count);

  a_one_read_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) ar_count - r_count <= 1);

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  a_bresp_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == 2'b00);

  a_rresp_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == 2'b00);

  // COMMAND HANDSHAKE
  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_sess
  ) && $stable(
      cmd_code
  ));

  a_cmd_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> cmd_code != 2'd0 && (cmd_sess >> SESS_AW) == 0);

  a_cmd_stalls_write :
  assert property (@(posedge clk) disable iff (!rst_n) aw_command && cmd_valid |-> !s_axil_wready);

  a_cmd_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_ready |=> !cmd_valid);

  // EVENT FIFO
  a_ev_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ev_count <= EV_DEPTH);

  a_ev_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_count + ev_take_first + ev_take_second + ev_take_third <= EV_DEPTH);

  a_ev_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) ev_pop |-> ev_count != 0);

  a_ev_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) 4'(ev_wr_ptr - ev_rd_ptr) == ev_count[3:0]);

  a_ev_second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n) ev_take_second |-> ev_take_first);
  a_ev_third_after_second :
  assert property (@(posedge clk) disable iff (!rst_n) ev_take_third |-> ev_take_second);
  a_ev_third_taken_unless_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_push_third && ev_count < EV_DEPTH - 2 |-> ev_take_third);

  a_ev_first_taken_unless_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_push_first && ev_count < EV_DEPTH |-> ev_take_first);

  a_ev_second_taken_unless_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_push_second && ev_count < EV_DEPTH - 1 |-> ev_take_second);

  a_ev_drop_sets_lost :
  assert property (@(posedge clk) disable iff (!rst_n) ev_drop |=> ev_lost);

  a_ev_lost_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) ev_lost && !sticky_clear |=> ev_lost);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == (irq_enable && ev_count != 0));

  // SESSION CONFIGURATION
  // Configuration of a session that is not CLOSED never changes.
  for (genvar sess = 0; sess < NS; sess++) begin : g_sess
    logic closed;

    assign closed = ctl_state[sess*4+:4] == OE_ST_CLOSED;

    a_config_frozen :
    assert property (@(posedge clk) disable iff (!rst_n) !closed |=> $stable(
        csr_send_en[sess]
    ) && $stable(
        csr_remote_mac[sess*48+:48]
    ) && $stable(
        csr_remote_ip[sess*32+:32]
    ) && $stable(
        csr_local_port[sess*16+:16]
    ) && $stable(
        csr_remote_port[sess*16+:16]
    ) && $stable(
        csr_iss[sess*32+:32]
    ) && $stable(
        csr_rcv_wnd[sess*16+:16]
    ) && $stable(
        csr_inflight[sess*16+:16]
    ));
  end

endmodule
