// Transmit scheduler's room per session: peer window, in-flight cap and MSS.
module sptr_oe_txsched_room #(
    parameter SESS_AW = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [(32<<SESS_AW)-1:0] ctl_snd_una,
    input wire [(16<<SESS_AW)-1:0] ctl_snd_wnd,
    input wire [(16<<SESS_AW)-1:0] ctl_peer_mss,
    input wire [(16<<SESS_AW)-1:0] csr_inflight,
    input wire [(32<<SESS_AW)-1:0] frm_snd_nxt,

    output reg [(11<<SESS_AW)-1:0] room_wnd,
    output reg [(11<<SESS_AW)-1:0] room_cap,
    output reg [(11<<SESS_AW)-1:0] room_mss
);

  `include "sptr_oe_defs.vh"

  // SIZES
  localparam NS = 1 << SESS_AW;
  localparam ROOM_W = OE_ROOM_W;
  localparam LOW_W = OE_WND_W;
  localparam HIGH_W = OE_SEQ_W - LOW_W;

  // ROOM
  // Each room is one cycle behind the session variables. The window and cap rooms are
  // una + limit - nxt modulo 2^32, none when bit 31 is set, and held to 1,024 bytes.
  //
  // The sum is split at bit 16 so that no carry runs the whole word. The low halves are added
  // with 2^16 so that their carry out is 0, 1 or 2, and the upper half, una - nxt - 1 plus
  // that carry, is decided for each of the three carries beside the low add.
  function [ROOM_W-1:0] room_limit;
    input [LOW_W-1:0] room;
    begin
      if (room[LOW_W-1:10] != {(LOW_W - 10) {1'b0}}) begin
        room_limit = OE_ROOM_CAP;
      end else begin
        room_limit = {1'b0, room[9:0]};
      end
    end
  endfunction

  function [ROOM_W-1:0] room_split;
    input [LOW_W+1:0] low;  // 2^16 + una + limit - nxt on the low halves
    input [2:0] high_zero;  // upper half zero, for a carry of 0, 1 and 2
    input [2:0] high_neg;  // upper half negative, likewise
    reg zero;
    reg neg;
    begin
      case (low[LOW_W+1:LOW_W])
        2'd0: begin
          zero = high_zero[0];
          neg  = high_neg[0];
        end
        2'd1: begin
          zero = high_zero[1];
          neg  = high_neg[1];
        end
        default: begin
          zero = high_zero[2];
          neg  = high_neg[2];
        end
      endcase
      if (neg) begin
        room_split = {ROOM_W{1'b0}};
      end else if (!zero) begin
        room_split = OE_ROOM_CAP;
      end else begin
        room_split = room_limit(low[LOW_W-1:0]);
      end
    end
  endfunction

  genvar sess_index;
  genvar carry;
  generate
    for (sess_index = 0; sess_index < NS; sess_index = sess_index + 1) begin : g_room
      wire [OE_SEQ_W-1:0] una;
      wire [OE_SEQ_W-1:0] nxt;
      wire [   LOW_W+1:0] wnd_low;
      wire [   LOW_W+1:0] cap_low;
      wire [         2:0] high_zero;
      wire [         2:0] high_neg;
      wire [        15:0] mss;

      assign una = ctl_snd_una[32*sess_index+:32];
      assign nxt = frm_snd_nxt[32*sess_index+:32];
      assign mss = ctl_peer_mss[16*sess_index+:16];
      assign wnd_low = {2'b01, una[LOW_W-1:0]} + {2'b00, ctl_snd_wnd[16*sess_index+:16]} -
          {2'b00, nxt[LOW_W-1:0]};
      assign cap_low = {2'b01, una[LOW_W-1:0]} + {2'b00, csr_inflight[16*sess_index+:16]} -
          {2'b00, nxt[LOW_W-1:0]};

      for (carry = 0; carry < 3; carry = carry + 1) begin : g_carry
        localparam [HIGH_W-1:0] CARRY = carry;
        wire [HIGH_W-1:0] high;

        assign high = una[OE_SEQ_W-1:LOW_W] + ~nxt[OE_SEQ_W-1:LOW_W] + CARRY;
        assign high_zero[carry] = high == {HIGH_W{1'b0}};
        assign high_neg[carry] = high[HIGH_W-1];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          room_wnd[ROOM_W*sess_index+:ROOM_W] <= {ROOM_W{1'b0}};
          room_cap[ROOM_W*sess_index+:ROOM_W] <= {ROOM_W{1'b0}};
          room_mss[ROOM_W*sess_index+:ROOM_W] <= {ROOM_W{1'b0}};
        end else begin
          room_wnd[ROOM_W*sess_index+:ROOM_W] <= room_split(wnd_low, high_zero, high_neg);
          room_cap[ROOM_W*sess_index+:ROOM_W] <= room_split(cap_low, high_zero, high_neg);
          room_mss[ROOM_W*sess_index+:ROOM_W] <= room_limit(mss);
        end
      end
    end
  endgenerate

endmodule
