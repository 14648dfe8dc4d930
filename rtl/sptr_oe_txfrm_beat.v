// Framer beat contents: the header bytes of a beat, or payload shifted by the header.
module sptr_oe_txfrm_beat (
    input wire [ 6:0] beat,
    input wire [47:0] csr_local_mac,
    input wire [31:0] csr_local_ip,
    input wire [ 7:0] csr_ttl,
    input wire [ 5:0] csr_dscp,
    input wire [15:0] csr_local_mss,

    input wire        frame_pay,
    input wire        frame_syn,
    input wire [47:0] frame_remote_mac,
    input wire [31:0] frame_remote_ip,
    input wire [15:0] frame_tot_len,
    input wire [15:0] frame_ip_id,
    input wire [15:0] frame_local_port,
    input wire [15:0] frame_remote_port,
    input wire [15:0] frame_off_flags,
    input wire [15:0] frame_window,
    input wire [16:0] frame_ip_fold,
    input wire [16:0] frame_tcp_fold,
    input wire [31:0] seq,
    input wire [31:0] ack,

    input wire        chunk_beat,
    input wire [15:0] chunk_low,   // payload bytes that follow the carried six
    input wire [47:0] carry,

    output reg [63:0] beat_data
);

  `include "sptr_oe_defs.vh"

  localparam [7:0] MSS_KIND = 8'd2;
  localparam [7:0] MSS_LEN = 8'd4;

  function [7:0] byte_of;
    input [47:0] field;
    input integer index;  // byte 0 is the most significant of the field
    input integer count;  // bytes in the field
    begin
      byte_of = field[8*(count-1-index)+:8];
    end
  endfunction

  // CHECKSUMS
  // The last end-around carry and the complement are left to the beat that carries each sum.
  wire [15:0] ip_fold;
  wire [15:0] ip_csum;
  wire [15:0] tcp_fold;
  wire [15:0] tcp_csum;

  assign ip_fold  = frame_ip_fold[15:0] + {15'd0, frame_ip_fold[16]};
  assign ip_csum  = ~ip_fold;
  assign tcp_fold = frame_tcp_fold[15:0] + {15'd0, frame_tcp_fold[16]};
  assign tcp_csum = ~tcp_fold;

  // FIELDS
  // Byte 0 of a beat is its least significant byte.
  wire [47:0] local_mac;
  wire [47:0] remote_mac;
  wire [31:0] local_ip;
  wire [31:0] remote_ip;
  wire [15:0] tot_len;
  wire [15:0] ip_id;
  wire [15:0] local_port;
  wire [15:0] remote_port;
  wire [15:0] off_flags;
  wire [15:0] window;
  wire [15:0] beat6_tail;

  assign local_mac = csr_local_mac;
  assign remote_mac = frame_remote_mac;
  assign local_ip = csr_local_ip;
  assign remote_ip = frame_remote_ip;
  assign tot_len = frame_tot_len;
  assign ip_id = frame_ip_id;
  assign local_port = frame_local_port;
  assign remote_port = frame_remote_port;
  assign off_flags = frame_off_flags;
  assign window = frame_window;
  assign beat6_tail = frame_pay ? chunk_low : frame_syn ? {MSS_LEN, MSS_KIND} : 16'd0;

  // BEATS
  always @(*) begin
    case (beat)
      7'd0: begin
        beat_data = {
          byte_of(local_mac, 1, 6),
          byte_of(local_mac, 0, 6),
          byte_of(remote_mac, 5, 6),
          byte_of(remote_mac, 4, 6),
          byte_of(remote_mac, 3, 6),
          byte_of(remote_mac, 2, 6),
          byte_of(remote_mac, 1, 6),
          byte_of(remote_mac, 0, 6)
        };
      end
      7'd1: begin
        beat_data = {
          csr_dscp,
          2'b00,
          OE_IP_VER_IHL,
          OE_ETYPE_IPV4[7:0],
          OE_ETYPE_IPV4[15:8],
          byte_of(local_mac, 5, 6),
          byte_of(local_mac, 4, 6),
          byte_of(local_mac, 3, 6),
          byte_of(local_mac, 2, 6)
        };
      end
      7'd2: begin
        beat_data = {
          OE_IP_PROTO_TCP,
          csr_ttl,
          OE_IP_FLAGS_DF[7:0],
          OE_IP_FLAGS_DF[15:8],
          ip_id[7:0],
          ip_id[15:8],
          tot_len[7:0],
          tot_len[15:8]
        };
      end
      7'd3: begin
        beat_data = {
          remote_ip[23:16],
          remote_ip[31:24],
          local_ip[7:0],
          local_ip[15:8],
          local_ip[23:16],
          local_ip[31:24],
          ip_csum[7:0],
          ip_csum[15:8]
        };
      end
      7'd4: begin
        beat_data = {
          seq[23:16],
          seq[31:24],
          remote_port[7:0],
          remote_port[15:8],
          local_port[7:0],
          local_port[15:8],
          remote_ip[7:0],
          remote_ip[15:8]
        };
      end
      7'd5: begin
        beat_data = {
          off_flags[7:0],
          off_flags[15:8],
          ack[7:0],
          ack[15:8],
          ack[23:16],
          ack[31:24],
          seq[7:0],
          seq[15:8]
        };
      end
      7'd6: begin
        beat_data = {beat6_tail, 16'd0, tcp_csum[7:0], tcp_csum[15:8], window[7:0], window[15:8]};
      end
      default: begin
        if (frame_syn) begin
          beat_data = {48'd0, csr_local_mss[7:0], csr_local_mss[15:8]};
        end else if (chunk_beat) begin
          beat_data = {chunk_low, carry};
        end else begin
          beat_data = {16'd0, carry};
        end
      end
    endcase
  end

endmodule
