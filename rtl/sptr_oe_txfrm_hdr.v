// Framer header sums of one frame slot: IP header sum and the TCP sum short of seq and ACK.
module sptr_oe_txfrm_hdr (
    input wire clk,

    input wire [ 5:0] csr_dscp,
    input wire [ 7:0] csr_ttl,
    input wire [31:0] csr_local_ip,
    input wire [15:0] csr_local_mss,

    input wire        slot_syn,
    input wire [15:0] slot_tot_len,
    input wire [15:0] slot_tcp_len,
    input wire [15:0] slot_id,
    input wire [31:0] slot_remote_ip,
    input wire [15:0] slot_local_port,
    input wire [15:0] slot_remote_port,
    input wire [15:0] slot_offset_flags,
    input wire [15:0] slot_window,
    input wire [15:0] slot_sum,
    input wire [31:0] slot_seq_base,
    input wire        slot_seq_dec,

    output reg [16:0] hdr_ip_fold,
    output reg [19:0] hdr_tcp_pre,
    output reg [31:0] hdr_seq_alt,
    output reg [31:0] hdr_syn_next
);

  `include "sptr_oe_defs.vh"

  // The slot fields hold still from the go until the frame's last beat, so these registers
  // run every cycle and are settled three cycles after the go is captured.

  // IP HEADER WORDS
  wire [15:0] ip_word0;
  wire [15:0] ip_word4;
  reg  [17:0] ip_part0;
  reg  [17:0] ip_part1;
  reg  [17:0] ip_part2;
  reg  [19:0] ip_total;

  assign ip_word0 = {OE_IP_VER_IHL, csr_dscp, 2'b00};
  assign ip_word4 = {csr_ttl, OE_IP_PROTO_TCP};

  always @(posedge clk) begin
    ip_part0 <= {2'b00, ip_word0} + {2'b00, slot_tot_len} + {2'b00, slot_id};
    ip_part1 <= {2'b00, OE_IP_FLAGS_DF} + {2'b00, ip_word4} + {2'b00, csr_local_ip[31:16]};
    ip_part2    <= {2'b00, csr_local_ip[15:0]} + {2'b00, slot_remote_ip[31:16]} +
        {2'b00, slot_remote_ip[15:0]};
    ip_total <= {2'b00, ip_part0} + {2'b00, ip_part1} + {2'b00, ip_part2};
    hdr_ip_fold <= {1'b0, ip_total[15:0]} + {13'd0, ip_total[19:16]};
  end

  // TCP PSEUDO-HEADER, HEADER AND PAYLOAD
  localparam [15:0] MSS_KIND_LEN = 16'h0204;

  wire [15:0] proto_len;
  wire [15:0] option_kind;
  wire [15:0] option_mss;
  reg  [17:0] tcp_part0;
  reg  [17:0] tcp_part1;
  reg  [17:0] tcp_part2;
  reg  [17:0] tcp_part3;
  reg  [18:0] tcp_half0;
  reg  [18:0] tcp_half1;

  assign proto_len   = slot_tcp_len + {8'd0, OE_IP_PROTO_TCP};
  assign option_kind = slot_syn ? MSS_KIND_LEN : 16'd0;
  assign option_mss  = slot_syn ? csr_local_mss : 16'd0;

  always @(posedge clk) begin
    tcp_part0 <= {2'b00, csr_local_ip[31:16]} + {2'b00, csr_local_ip[15:0]} +
        {2'b00, slot_remote_ip[31:16]};
    tcp_part1 <= {2'b00, slot_remote_ip[15:0]} + {2'b00, proto_len} + {2'b00, slot_local_port};
    tcp_part2 <= {2'b00, slot_remote_port} + {2'b00, slot_offset_flags} + {2'b00, slot_window};
    tcp_part3 <= {2'b00, option_kind} + {2'b00, option_mss} + {2'b00, slot_sum};
    tcp_half0 <= {1'b0, tcp_part0} + {1'b0, tcp_part1};
    tcp_half1 <= {1'b0, tcp_part2} + {1'b0, tcp_part3};
    hdr_tcp_pre <= {1'b0, tcp_half0} + {1'b0, tcp_half1};
  end

  // SEQUENCE NUMBERS OTHER THAN SND_NXT
  // A probe and a FIN sent again take one less than their base, and a SYN's base is the ISS.
  always @(posedge clk) begin
    hdr_seq_alt  <= slot_seq_base - {31'd0, slot_seq_dec};
    hdr_syn_next <= slot_seq_base + 32'd1;
  end

endmodule
