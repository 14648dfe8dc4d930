// Occupancy cover points of one searchable write buffer, counted from its own ports.
module sptr_cover_wbuf #(
    parameter DEPTH = 1,
    parameter ROLE  = 0
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop
);

  // Buffer roles, one pair of labels each
  localparam ROLE_ACCOUNT = 0;
  localparam ROLE_ISSUER = 1;
  localparam ROLE_RESERVATION = 2;
  localparam ROLE_FILLED_NET = 3;
  localparam ROLE_OPEN_ORDER = 4;

  int level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) level <= 0;
    else level <= level + int'(push) - int'(pop);
  end

  // The buffer holds its whole depth, and its oldest entry waits because the RAM port is taken
  logic full;
  logic waiting;

  assign full = level == DEPTH;
  assign waiting = level != 0 && !pop;

  default clocking cb @(posedge clk);
  endclocking

  if (ROLE == ROLE_ACCOUNT) begin : g_account
    c_account_wbuf_full :
    cover property (disable iff (!rst_n) full);
    c_account_wbuf_wait :
    cover property (disable iff (!rst_n) waiting);
  end else if (ROLE == ROLE_ISSUER) begin : g_issuer
    c_issuer_wbuf_full :
    cover property (disable iff (!rst_n) full);
    c_issuer_wbuf_wait :
    cover property (disable iff (!rst_n) waiting);
  end else if (ROLE == ROLE_RESERVATION) begin : g_reservation
    c_reservation_wbuf_full :
    cover property (disable iff (!rst_n) full);
    c_reservation_wbuf_wait :
    cover property (disable iff (!rst_n) waiting);
  end else if (ROLE == ROLE_FILLED_NET) begin : g_filled_net
    c_filled_net_wbuf_full :
    cover property (disable iff (!rst_n) full);
    c_filled_net_wbuf_wait :
    cover property (disable iff (!rst_n) waiting);
  end else begin : g_open_order
    c_open_order_wbuf_full :
    cover property (disable iff (!rst_n) full);
    c_open_order_wbuf_wait :
    cover property (disable iff (!rst_n) waiting);
  end

endmodule
